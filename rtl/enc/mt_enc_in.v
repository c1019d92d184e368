`default_nettype none

module mt_enc_in #(
    parameter DATA_W  = 64,
    parameter KEEP_W  = 8,
    parameter INDEX_W = 10
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_axis_enc_tvalid,
    output wire               s_axis_enc_tready,
    input  wire [ DATA_W-1:0] s_axis_enc_tdata,
    input  wire [ KEEP_W-1:0] s_axis_enc_tkeep,
    input  wire               s_axis_enc_tlast,
    input  wire               buffer_free,
    input  wire               frame_done,
    input  wire               input_block_next,
    input  wire               code_next,
    input  wire               parity_code,
    input  wire               parity_valid,
    output wire               parity_ready,
    input  wire [ DATA_W-1:0] parity_data,
    input  wire               parity_last,
    output wire               payload_end,
    output wire               payload_good,
    output wire               payload_open,
    output wire               payload_code,
    output wire               beat_valid,
    output wire [INDEX_W-1:0] beat_index,
    output wire [ DATA_W-1:0] beat_word,
    output wire               beat_code,
    output wire               enc_error
);

  localparam CRC_W = 32;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB88320;
  localparam [INDEX_W-1:0] LAST_INDEX_A = 10'd527;
  localparam [INDEX_W-1:0] LAST_INDEX_B = 10'd515;
  localparam [KEEP_W-1:0] KEEP_FULL = 8'hFF;
  localparam [KEEP_W-1:0] KEEP_LAST = 8'h0F;

  // crc-32 over the low bits of a word, least significant bit first
  function [CRC_W-1:0] crc_step;
    input [CRC_W-1:0] crc_in;
    input [DATA_W-1:0] data;
    input integer bits;
    integer i;
    reg feedback;
    begin
      crc_step = crc_in;
      for (i = 0; i < bits; i = i + 1) begin
        feedback = crc_step[0] ^ data[i];
        crc_step = (crc_step >> 1) ^ (CRC_POLY & {CRC_W{feedback}});
      end
    end
  endfunction

  // input register pair
  reg                main_valid_q;
  reg  [ DATA_W-1:0] main_data_q;
  reg                main_full_q;
  reg                main_half_q;
  reg                main_last_q;
  reg                main_code_q;
  reg                skid_valid_q;
  reg  [ DATA_W-1:0] skid_data_q;
  reg                skid_full_q;
  reg                skid_half_q;
  reg                skid_last_q;
  reg                skid_code_q;
  reg                ready_q;
  reg                input_ready_q;

  // length check as beats are accepted
  reg  [INDEX_W-1:0] accept_index_q;
  reg                accept_bad_q;

  // code of the payload being accepted
  reg                accept_code_q;

  // framing
  reg  [INDEX_W-1:0] index_q;
  reg                discard_q;
  reg                hold_q;
  reg  [  CRC_W-1:0] crc_q;
  reg                error_q;

  // beat to the accumulator
  reg                out_valid_q;
  reg  [INDEX_W-1:0] out_index_q;
  reg  [ DATA_W-1:0] out_word_q;
  reg                out_code_q;

  wire               accept;
  wire               parity_accept;
  wire [ DATA_W-1:0] in_data;
  wire [ KEEP_W-1:0] in_keep;
  wire               in_last;
  wire               in_code;
  wire [INDEX_W-1:0] accept_last_index;
  wire [INDEX_W-1:0] last_index;
  wire               accept_good;
  wire               take;
  wire               main_free;
  wire               skid_valid_next;
  wire               at_first;
  wire               at_last;
  wire               beat_good;
  wire [  CRC_W-1:0] crc_base;
  wire [  CRC_W-1:0] crc_full;
  wire [  CRC_W-1:0] crc_final;

  assign s_axis_enc_tready = input_ready_q;
  assign parity_ready = ready_q;
  assign beat_valid = out_valid_q;
  assign beat_index = out_index_q;
  assign beat_word = out_word_q;
  assign beat_code = out_code_q;
  assign enc_error = error_q;

  // The parity source is served only while the input is blocked, so the two
  // sources never meet.
  assign parity_accept = parity_valid && ready_q;
  assign accept = (s_axis_enc_tvalid && input_ready_q) || parity_accept;
  assign in_data = parity_accept ? parity_data : s_axis_enc_tdata;
  assign in_keep = parity_accept ? (parity_last ? KEEP_LAST : KEEP_FULL) : s_axis_enc_tkeep;
  assign in_last = parity_accept ? parity_last : s_axis_enc_tlast;

  // A payload takes its code with its first beat: the group's code for a
  // parity payload, else the setting in force after this edge.
  assign in_code = payload_open ? accept_code_q : (parity_accept ? parity_code : code_next);

  // The same rule as the framing below, one stage early, so that the group
  // count is known on the edge that accepts a payload's last beat.
  assign accept_last_index = accept_code_q ? LAST_INDEX_B : LAST_INDEX_A;
  assign accept_good = !accept_bad_q &&
      ((accept_index_q == accept_last_index) ? (in_last && (in_keep == KEEP_LAST)) :
                                               (!in_last && (in_keep == KEEP_FULL)));
  assign payload_end = accept && in_last;
  assign payload_good = payload_end && accept_good;
  assign payload_open = (accept_index_q != {INDEX_W{1'b0}}) || accept_bad_q;
  assign payload_code = accept_code_q;

  // A payload starts only when the accumulators are free and a buffer is
  // empty. Discarded beats and later beats of a payload never wait.
  assign at_first = (index_q == {INDEX_W{1'b0}});
  assign last_index = main_code_q ? LAST_INDEX_B : LAST_INDEX_A;
  assign at_last = (index_q == last_index);
  assign take = main_valid_q && (discard_q || !at_first || (!hold_q && buffer_free));
  assign main_free = !main_valid_q || take;
  assign skid_valid_next = !main_free && (skid_valid_q || accept);

  assign beat_good = at_last ? (main_half_q && main_last_q) : (main_full_q && !main_last_q);

  assign crc_base = at_first ? {CRC_W{1'b1}} : crc_q;
  assign crc_full = crc_step(crc_base, main_data_q, DATA_W);
  assign crc_final = crc_step(crc_base, main_data_q, CRC_W);

  // ready and valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      input_ready_q <= 1'b0;
      main_valid_q  <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else begin
      ready_q       <= !skid_valid_next;
      input_ready_q <= !skid_valid_next && !input_block_next;
      skid_valid_q  <= skid_valid_next;
      if (main_free) begin
        main_valid_q <= skid_valid_q || accept;
      end
    end
  end

  // accepted beats of the payload
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_index_q <= {INDEX_W{1'b0}};
      accept_bad_q   <= 1'b0;
    end else if (accept) begin
      if (in_last) begin
        accept_index_q <= {INDEX_W{1'b0}};
        accept_bad_q   <= 1'b0;
      end else if (accept_good) begin
        accept_index_q <= accept_index_q + 1'b1;
      end else begin
        accept_bad_q <= 1'b1;
      end
    end
  end

  // payload code
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_code_q <= 1'b0;
    end else if (accept) begin
      accept_code_q <= in_code;
    end
  end

  // beat registers
  always @(posedge clk) begin
    if (main_free) begin
      if (skid_valid_q) begin
        main_data_q <= skid_data_q;
        main_full_q <= skid_full_q;
        main_half_q <= skid_half_q;
        main_last_q <= skid_last_q;
        main_code_q <= skid_code_q;
      end else if (accept) begin
        main_data_q <= in_data;
        main_full_q <= (in_keep == KEEP_FULL);
        main_half_q <= (in_keep == KEEP_LAST);
        main_last_q <= in_last;
        main_code_q <= in_code;
      end
    end else if (accept) begin
      skid_data_q <= in_data;
      skid_full_q <= (in_keep == KEEP_FULL);
      skid_half_q <= (in_keep == KEEP_LAST);
      skid_last_q <= in_last;
      skid_code_q <= in_code;
    end
  end

  // framing and length check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q     <= {INDEX_W{1'b0}};
      discard_q   <= 1'b0;
      hold_q      <= 1'b0;
      error_q     <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      error_q     <= 1'b0;
      out_valid_q <= 1'b0;
      if (frame_done) begin
        hold_q <= 1'b0;
      end
      if (take) begin
        if (discard_q) begin
          discard_q <= !main_last_q;
        end else if (beat_good) begin
          out_valid_q <= 1'b1;
          if (at_last) begin
            index_q <= {INDEX_W{1'b0}};
            hold_q  <= 1'b1;
          end else begin
            index_q <= index_q + 1'b1;
          end
        end else begin
          error_q   <= 1'b1;
          index_q   <= {INDEX_W{1'b0}};
          discard_q <= !main_last_q;
        end
      end
    end
  end

  // crc and the outgoing word, with the crc in the upper half of the last beat
  always @(posedge clk) begin
    if (take && !discard_q) begin
      crc_q       <= crc_full;
      out_index_q <= index_q;
      out_code_q  <= main_code_q;
      out_word_q  <= at_last ? {~crc_final, main_data_q[CRC_W-1:0]} : main_data_q;
    end
  end

endmodule

`default_nettype wire
