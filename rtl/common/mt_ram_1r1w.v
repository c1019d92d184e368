`default_nettype none

module mt_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  localparam AW = $clog2(DEPTH);
  localparam MAX_FLOP_BITS = 4096;
  localparam MACRO_KINDS = 3;

`ifdef MT_USE_MACROS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif

  localparam USE_MACRO = MACROS_ENABLED && (WIDTH * DEPTH > MAX_FLOP_BITS);

  // register-file macro catalogue
  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 64;
        1: macro_depth = 128;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  // footprint in um2, including the 2 um placement halo on each side
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 396;
        1: macro_area = 465;
        default: macro_area = 210;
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

  // smallest total footprint, then fewest macros
  function integer best_kind;
    input integer kinds;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = macro_tiles(0) * macro_area(0);
      for (kind = 1; kind < kinds; kind = kind + 1) begin
        cost = macro_tiles(kind) * macro_area(kind);
        if ((cost < best_cost) || ((cost == best_cost) && (macro_tiles(
                kind
            ) < macro_tiles(
                best_kind
            )))) begin
          best_kind = kind;
          best_cost = cost;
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
      wire [MAW-1:0] macro_raddr;
      wire [MAW-1:0] macro_waddr;
      wire [BANK_BITS-1:0] read_bank;
      wire [BANK_BITS-1:0] write_bank;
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
        assign macro_raddr = raddr[MAW-1:0];
        assign macro_waddr = waddr[MAW-1:0];
      end else begin : g_addr_narrow
        assign macro_raddr = {{(MAW - AW) {1'b0}}, raddr};
        assign macro_waddr = {{(MAW - AW) {1'b0}}, waddr};
      end

      if (BANKS > 1) begin : g_banks
        assign read_bank  = raddr[AW-1:MAW];
        assign write_bank = waddr[AW-1:MAW];
      end else begin : g_one_bank
        assign read_bank  = 1'b0;
        assign write_bank = 1'b0;
      end

      // The bank select is one flag a bank, loaded every cycle from re, so it is
      // known one edge into reset without a reset of its own. Read data is defined
      // only in the cycle after a read, and every other cycle shows bank 0.
      always @(posedge clk) begin
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          bank_read_q[bank_index] <= re && (read_bank == bank_index[BANK_BITS-1:0]);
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

      // A read of the word written in the same cycle returns undefined data, so
      // every user must keep the two apart or bypass the new word itself.
      genvar b;
      genvar s;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire bank_re = re && (read_bank == b);
        wire bank_we = we && (write_bank == b);

        for (s = 0; s < SLICES; s = s + 1) begin : g_slice
          localparam LSB = (b * SLICES + s) * MW;

          if (KIND == 0) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(bank_re),
                .raddr_in(macro_raddr),
                .rdata_out(macro_rdata[LSB+:MW]),
                .wclk(clk),
                .wen_in(bank_we),
                .waddr_in(macro_waddr),
                .wdata_in(wide_wdata[s*MW+:MW]),
                .wmask_in({MW{1'b1}})
            );
          end else if (KIND == 1) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(bank_re),
                .raddr_in(macro_raddr),
                .rdata_out(macro_rdata[LSB+:MW]),
                .wclk(clk),
                .wen_in(bank_we),
                .waddr_in(macro_waddr),
                .wdata_in(wide_wdata[s*MW+:MW]),
                .wmask_in({MW{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(bank_re),
                .raddr_in(macro_raddr),
                .rdata_out(macro_rdata[LSB+:MW]),
                .wclk(clk),
                .wen_in(bank_we),
                .waddr_in(macro_waddr),
                .wdata_in(wide_wdata[s*MW+:MW]),
                .wmask_in({MW{1'b1}})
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
        assign read_word = mem[raddr];
      end else begin : g_partial
        localparam [AW:0] LIMIT = DEPTH[AW:0];
        assign read_word = ({1'b0, raddr} < LIMIT) ? mem[raddr] : mem[DEPTH-1];
      end

      // The flops return the old word on a read of the word being written. The
      // register-file macros give no such promise.
      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= read_word;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
