`default_nettype none

module mt_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam AW = $clog2(DEPTH);
  localparam MAX_FLOP_BITS = 4096;
  localparam MACRO_KINDS = 5;

`ifdef MT_USE_MACROS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif

  localparam USE_MACRO = MACROS_ENABLED && (WIDTH * DEPTH > MAX_FLOP_BITS);

  // one-port macro catalogue
  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 256;
        1: macro_width = 256;
        2: macro_width = 39;
        3: macro_width = 32;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 256;
        1: macro_depth = 64;
        2: macro_depth = 2048;
        3: macro_depth = 256;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  // footprint in um2, including the 2 um placement halo on each side
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 3278;
        1: macro_area = 1892;
        2: macro_area = 4151;
        3: macro_area = 569;
        default: macro_area = 530;
      endcase
    end
  endfunction

  function integer macro_tiles;
    input integer kind;
    begin
      macro_tiles = ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) *
          ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind));
    end
  endfunction

  // Fewest macros among the kinds within 2% of the smallest total footprint,
  // then the smaller footprint. Many small macros cost the layout more than
  // the percent of area that a few large ones waste.
  function integer smallest_cost;
    input integer kinds;
    integer kind;
    begin
      smallest_cost = macro_tiles(0) * macro_area(0);
      for (kind = 1; kind < kinds; kind = kind + 1) begin
        if (macro_tiles(kind) * macro_area(kind) < smallest_cost) begin
          smallest_cost = macro_tiles(kind) * macro_area(kind);
        end
      end
    end
  endfunction

  function integer best_kind;
    input integer kinds;
    integer kind;
    integer cost;
    integer limit;
    begin
      limit = smallest_cost(kinds) * 102;
      best_kind = -1;
      for (kind = 0; kind < kinds; kind = kind + 1) begin
        cost = macro_tiles(kind) * macro_area(kind);
        if (cost * 100 <= limit) begin
          if ((best_kind < 0) || (macro_tiles(kind) < macro_tiles(best_kind)) ||
              ((macro_tiles(kind) == macro_tiles(best_kind)) &&
               (cost < macro_tiles(best_kind) * macro_area(best_kind)))) begin
            best_kind = kind;
          end
        end
      end
    end
  endfunction

  generate
    if (USE_MACRO) begin : g_macro
      localparam KIND = best_kind(MACRO_KINDS);
      localparam MW = macro_width(KIND);
      localparam MD = macro_depth(KIND);
      localparam MAW = $clog2(MD);
      localparam SLICES = (WIDTH + MW - 1) / MW;
      localparam BANKS = (DEPTH + MD - 1) / MD;
      localparam BANK_BITS = (BANKS > 1) ? AW - MAW : 1;

      wire [SLICES*MW-1:0] wide_wdata;
      wire [MAW-1:0] macro_addr;
      wire [BANK_BITS-1:0] bank;
      wire [BANKS*SLICES*MW-1:0] macro_rdata;
      // verilator lint_off UNUSEDSIGNAL
      reg [BANKS-1:0] bank_read_q;
      // verilator lint_on UNUSEDSIGNAL
      reg [WIDTH-1:0] rdata_mux;
      integer bank_index;

      // write data padding
      assign wide_wdata[WIDTH-1:0] = wdata;
      if (SLICES * MW > WIDTH) begin : g_pad
        assign wide_wdata[SLICES*MW-1:WIDTH] = {(SLICES * MW - WIDTH) {1'b0}};
      end

      // word address inside a bank
      if (AW >= MAW) begin : g_addr_wide
        assign macro_addr = addr[MAW-1:0];
      end else begin : g_addr_narrow
        assign macro_addr = {{(MAW - AW) {1'b0}}, addr};
      end

      if (BANKS > 1) begin : g_banks
        assign bank = addr[AW-1:MAW];
      end else begin : g_one_bank
        assign bank = 1'b0;
      end

      // The bank select is one flag a bank, loaded every cycle from ce, so it is
      // known one edge into reset without a reset of its own. Read data is defined
      // only in the cycle after a read, and every other cycle shows bank 0.
      always @(posedge clk) begin
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          bank_read_q[bank_index] <= ce && !we && (bank == bank_index[BANK_BITS-1:0]);
        end
      end

      // read mux
      always @(*) begin
        rdata_mux = macro_rdata[WIDTH-1:0];
        for (bank_index = 1; bank_index < BANKS; bank_index = bank_index + 1) begin
          if (bank_read_q[bank_index]) begin
            rdata_mux = macro_rdata[bank_index*SLICES*MW+:WIDTH];
          end
        end
      end

      assign rdata = rdata_mux;

      genvar b;
      genvar s;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire bank_ce = ce && (bank == b);

        for (s = 0; s < SLICES; s = s + 1) begin : g_slice
          localparam LSB = (b * SLICES + s) * MW;

          if (KIND == 0) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(bank_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wide_wdata[s*MW+:MW]),
                .rd_out(macro_rdata[LSB+:MW])
            );
          end else if (KIND == 1) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(bank_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wide_wdata[s*MW+:MW]),
                .rd_out(macro_rdata[LSB+:MW])
            );
          end else if (KIND == 2) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(bank_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wide_wdata[s*MW+:MW]),
                .rd_out(macro_rdata[LSB+:MW])
            );
          end else if (KIND == 3) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(bank_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wide_wdata[s*MW+:MW]),
                .rd_out(macro_rdata[LSB+:MW])
            );
          end else begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(bank_ce),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wide_wdata[s*MW+:MW]),
                .rd_out(macro_rdata[LSB+:MW])
            );
          end
        end
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      assign rdata = rdata_q;

      wire [WIDTH-1:0] read_word;

      // An address past the end of a depth that is not a power of two reads the
      // last word, so simulation and netlist agree.
      if (DEPTH == (1 << AW)) begin : g_full
        assign read_word = mem[addr];
      end else begin : g_partial
        localparam [AW:0] LIMIT = DEPTH[AW:0];
        assign read_word = ({1'b0, addr} < LIMIT) ? mem[addr] : mem[DEPTH-1];
      end

      // read data is undefined after a write
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
            rdata_q   <= {WIDTH{1'bx}};
          end else begin
            rdata_q <= read_word;
          end
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
