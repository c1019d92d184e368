`default_nettype none

module mt_enc_sum #(
    parameter DATA_W  = 64,
    parameter INDEX_W = 10
) (
    clk,
    rst_n,
    out_transfer,
    out_last,
    out_member,
    out_index,
    out_code,
    out_word,
    readout_start,
    parity_size,
    parity_two,
    parity_code,
    parity_valid,
    parity_ready,
    parity_data,
    parity_last
);

  `include "mt_params.vh"
  `include "mt_gf_tables.vh"

  localparam SYMBOLS = DATA_W / GF_SYM_W;
  localparam HALF_W = DATA_W / 2;
  localparam WORDS = 528;
  localparam [INDEX_W-1:0] LAST_WORD_A = 10'd527;
  localparam [INDEX_W-1:0] LAST_WORD_B = 10'd515;

  // Beats in flight from a read to the input are bounded by credits, so the
  // fifo never overflows. Eight covers the five-cycle loop.
  localparam FIFO_DEPTH = 8;
  localparam FIFO_PTR_W = 3;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] CREDITS = 4'd8;
  localparam FIFO_W = DATA_W + 1;

  input wire clk;
  input wire rst_n;

  input wire out_transfer;
  input wire out_last;
  input wire out_member;
  input wire [OEC_INDEX_W-1:0] out_index;
  input wire out_code;
  input wire [DATA_W-1:0] out_word;

  input wire readout_start;
  input wire [OEC_G_W-1:0] parity_size;
  input wire parity_two;
  input wire parity_code;

  output wire parity_valid;
  input wire parity_ready;
  output wire [DATA_W-1:0] parity_data;
  output wire parity_last;

  // output beat count
  reg  [   INDEX_W-1:0] beat_q;

  // add stage 1: beat and its weight
  reg                   add_valid_q;
  reg                   add_first_q;
  reg  [   INDEX_W-1:0] add_index_q;
  reg  [    DATA_W-1:0] add_word_q;
  reg  [  GF_SYM_W-1:0] add_weight_q;

  // add stage 2: weighted beat, sums read
  reg                   mix_valid_q;
  reg                   mix_first_q;
  reg  [   INDEX_W-1:0] mix_index_q;
  reg  [    DATA_W-1:0] mix_word_q;
  reg  [    DATA_W-1:0] mix_product_q;

  // add stage 3: write back
  reg                   write_valid_q;
  reg  [   INDEX_W-1:0] write_index_q;
  reg  [    DATA_W-1:0] write_a_q;
  reg  [    DATA_W-1:0] write_b_q;

  // solve constants
  reg  [  GF_SYM_W-1:0] alpha_b_q;
  reg  [  GF_SYM_W-1:0] pair_q;
  reg  [  GF_SYM_W-1:0] pair_log_q;
  reg  [  GF_SYM_W-1:0] inverse_q;

  // readout sequencer
  reg                   reading_q;
  reg                   pass_q;
  reg  [   INDEX_W-1:0] read_index_q;
  reg  [   COUNT_W-1:0] credit_q;

  // readout pipeline
  reg                   load_valid_q;
  reg                   load_last_q;
  reg                   load_keep_a_q;
  reg                   load_keep_d_q;
  reg                   term_valid_q;
  reg                   term_last_q;
  reg                   term_keep_a_q;
  reg                   term_keep_d_q;
  reg  [    DATA_W-1:0] term_a_q;
  reg  [    DATA_W-1:0] term_b_q;
  reg                   solve_valid_q;
  reg                   solve_last_q;
  reg                   solve_keep_a_q;
  reg                   solve_keep_d_q;
  reg  [    DATA_W-1:0] solve_a_q;
  reg  [    DATA_W-1:0] solve_t_q;

  // fifo
  reg  [    FIFO_W-1:0] fifo_q         [0:FIFO_DEPTH-1];
  reg  [FIFO_PTR_W-1:0] write_ptr_q;
  reg  [FIFO_PTR_W-1:0] read_ptr_q;
  reg  [   COUNT_W-1:0] fifo_count_q;

  wire [   INDEX_W-1:0] out_last_word;
  wire [   INDEX_W-1:0] parity_last_word;
  wire                  issue;
  wire                  read_last;
  wire                  pop;
  wire                  ram_re;
  wire [   INDEX_W-1:0] ram_raddr;
  wire [    DATA_W-1:0] sum_a;
  wire [    DATA_W-1:0] sum_b;
  wire [    DATA_W-1:0] weighted;
  wire [    DATA_W-1:0] shifted;
  wire [    DATA_W-1:0] solved;
  wire [    DATA_W-1:0] parity_word;
  wire [    FIFO_W-1:0] fifo_head;

  // beat count on the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= {INDEX_W{1'b0}};
    end else if (out_transfer) begin
      beat_q <= out_last ? {INDEX_W{1'b0}} : beat_q + 1'b1;
    end
  end

  // Only payload bytes of a data codeword count. The upper half of the last
  // payload word (527 in code A, 515 in code B) holds the crc and is left out.
  assign out_last_word = out_code ? LAST_WORD_B : LAST_WORD_A;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q   <= 1'b0;
      mix_valid_q   <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      add_valid_q   <= out_transfer && out_member && (beat_q <= out_last_word);
      mix_valid_q   <= add_valid_q;
      write_valid_q <= mix_valid_q;
    end
  end

  always @(posedge clk) begin
    if (out_transfer) begin
      add_first_q  <= (out_index == {OEC_INDEX_W{1'b0}});
      add_index_q  <= beat_q;
      add_word_q   <= (beat_q == out_last_word) ? {{HALF_W{1'b0}}, out_word[HALF_W-1:0]} : out_word;
      add_weight_q <= gf_exp({{(GF_SYM_W - OEC_INDEX_W) {1'b0}}, out_index});
    end
  end

  // add stage 2
  always @(posedge clk) begin
    if (add_valid_q) begin
      mix_first_q   <= add_first_q;
      mix_index_q   <= add_index_q;
      mix_word_q    <= add_word_q;
      mix_product_q <= weighted;
    end
  end

  // The first data payload of a group overwrites the sums, so they are never
  // cleared.
  always @(posedge clk) begin
    if (mix_valid_q) begin
      write_index_q <= mix_index_q;
      write_a_q     <= mix_word_q ^ (mix_first_q ? {DATA_W{1'b0}} : sum_a);
      write_b_q     <= mix_product_q ^ (mix_first_q ? {DATA_W{1'b0}} : sum_b);
    end
  end

  // byte products
  genvar symbol;
  generate
    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_symbol
      mt_gf_mul u_weight (
          .a(add_weight_q),
          .b(add_word_q[symbol*GF_SYM_W+:GF_SYM_W]),
          .p(weighted[symbol*GF_SYM_W+:GF_SYM_W])
      );

      mt_gf_mul u_shift (
          .a(alpha_b_q),
          .b(term_a_q[symbol*GF_SYM_W+:GF_SYM_W]),
          .p(shifted[symbol*GF_SYM_W+:GF_SYM_W])
      );

      mt_gf_mul u_solve (
          .a(inverse_q),
          .b(solve_t_q[symbol*GF_SYM_W+:GF_SYM_W]),
          .p(solved[symbol*GF_SYM_W+:GF_SYM_W])
      );
    end
  endgenerate

  // Constants of the parity, alpha^(G+1) and 1 / (alpha^G + alpha^(G+1)). They
  // settle three cycles after a group is sealed, long before its readout.
  always @(posedge clk) begin
    alpha_b_q <= gf_exp({{(GF_SYM_W - OEC_G_W) {1'b0}}, parity_size} + 1'b1);
    pair_q <= gf_exp(
        {{(GF_SYM_W - OEC_G_W) {1'b0}}, parity_size}
    ) ^ gf_exp(
        {{(GF_SYM_W - OEC_G_W) {1'b0}}, parity_size} + 1'b1
    );
    pair_log_q <= gf_log(pair_q);
    inverse_q <= gf_exp(8'd255 - pair_log_q);
  end

  // readout sequencer, one pass a parity payload
  assign issue = reading_q && (credit_q != CREDITS);
  assign parity_last_word = parity_code ? LAST_WORD_B : LAST_WORD_A;
  assign read_last = (read_index_q == parity_last_word);
  assign pop = parity_valid && parity_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q    <= 1'b0;
      pass_q       <= 1'b0;
      read_index_q <= {INDEX_W{1'b0}};
      credit_q     <= {COUNT_W{1'b0}};
    end else begin
      if (readout_start) begin
        reading_q    <= 1'b1;
        pass_q       <= 1'b0;
        read_index_q <= {INDEX_W{1'b0}};
      end else if (issue) begin
        read_index_q <= read_last ? {INDEX_W{1'b0}} : read_index_q + 1'b1;
        if (read_last) begin
          pass_q <= 1'b1;
          if (pass_q == parity_two) begin
            reading_q <= 1'b0;
          end
        end
      end
      case ({
        issue, pop
      })
        2'b10:   credit_q <= credit_q + 1'b1;
        2'b01:   credit_q <= credit_q - 1'b1;
        default: credit_q <= credit_q;
      endcase
    end
  end

  // E = 1 sends A, E = 2 sends d_G on the first pass and A + d_G on the second
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q  <= 1'b0;
      term_valid_q  <= 1'b0;
      solve_valid_q <= 1'b0;
    end else begin
      load_valid_q  <= issue;
      term_valid_q  <= load_valid_q;
      solve_valid_q <= term_valid_q;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      load_last_q   <= read_last;
      load_keep_a_q <= !parity_two || pass_q;
      load_keep_d_q <= parity_two;
    end
    if (load_valid_q) begin
      term_last_q   <= load_last_q;
      term_keep_a_q <= load_keep_a_q;
      term_keep_d_q <= load_keep_d_q;
      term_a_q      <= sum_a;
      term_b_q      <= sum_b;
    end
    if (term_valid_q) begin
      solve_last_q   <= term_last_q;
      solve_keep_a_q <= term_keep_a_q;
      solve_keep_d_q <= term_keep_d_q;
      solve_a_q      <= term_a_q;
      solve_t_q      <= term_b_q ^ shifted;
    end
  end

  assign parity_word = ({DATA_W{solve_keep_a_q}} & solve_a_q) ^ ({DATA_W{solve_keep_d_q}} & solved);

  // fifo
  assign fifo_head = fifo_q[read_ptr_q];
  assign parity_valid = (fifo_count_q != {COUNT_W{1'b0}});
  assign parity_data = fifo_head[DATA_W-1:0];
  assign parity_last = fifo_head[DATA_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= {FIFO_PTR_W{1'b0}};
      read_ptr_q   <= {FIFO_PTR_W{1'b0}};
      fifo_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (solve_valid_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      case ({
        solve_valid_q, pop
      })
        2'b10:   fifo_count_q <= fifo_count_q + 1'b1;
        2'b01:   fifo_count_q <= fifo_count_q - 1'b1;
        default: fifo_count_q <= fifo_count_q;
      endcase
    end
  end

  always @(posedge clk) begin
    if (solve_valid_q) begin
      fifo_q[write_ptr_q] <= {solve_last_q, parity_word};
    end
  end

  // The readout and the sums of a data codeword never overlap, because the
  // input is blocked from the sealing payload until the parity is formed.
  assign ram_re = add_valid_q || issue;
  assign ram_raddr = issue ? read_index_q : add_index_q;

  // sums A and B
  mt_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(WORDS)
  ) u_sum_a (
      .clk(clk),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(sum_a),
      .we(write_valid_q),
      .waddr(write_index_q),
      .wdata(write_a_q)
  );

  mt_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(WORDS)
  ) u_sum_b (
      .clk(clk),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(sum_b),
      .we(write_valid_q),
      .waddr(write_index_q),
      .wdata(write_b_q)
  );

endmodule

`default_nettype wire
