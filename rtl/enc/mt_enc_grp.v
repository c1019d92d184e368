`default_nettype none

module mt_enc_grp (
    clk,
    rst_n,
    cfg_enc_group,
    cfg_enc_group_write,
    payload_end,
    payload_good,
    payload_open,
    payload_code,
    input_block_next,
    code_next,
    frame_done,
    commit_tag,
    out_transfer,
    out_last,
    port_tag,
    out_member,
    out_index,
    readout_start,
    parity_size,
    parity_two,
    parity_code
);

  `include "mt_params.vh"

  // codeword tag, the output sideband in its low bits
  localparam CODEWORD_TAG_W = ENC_TUSER_W + 3 + OEC_INDEX_W;
  localparam GROUP_TAG_W = CODEWORD_TAG_W - 1;
  localparam TAG_MEMBER = ENC_TUSER_W;
  localparam TAG_LAST_DATA = ENC_TUSER_W + 1;
  localparam TAG_INDEX_LSB = ENC_TUSER_W + 2;

  input wire clk;
  input wire rst_n;

  input wire [EGR_W-1:0] cfg_enc_group;
  input wire cfg_enc_group_write;

  input wire payload_end;
  input wire payload_good;
  input wire payload_open;
  input wire payload_code;
  output wire input_block_next;
  output wire code_next;

  input wire frame_done;
  output wire [CODEWORD_TAG_W-1:0] commit_tag;

  input wire out_transfer;
  input wire out_last;
  input wire [CODEWORD_TAG_W-1:0] port_tag;
  output wire out_member;
  output wire [OEC_INDEX_W-1:0] out_index;

  output wire readout_start;
  output wire [OEC_G_W-1:0] parity_size;
  output wire parity_two;
  output wire parity_code;

  localparam [OEC_E_W-1:0] E_TWO = 2'd2;

  wire [       OEC_G_W-1:0] cfg_size = cfg_enc_group[EGR_G_LSB+:OEC_G_W];
  wire [       OEC_E_W-1:0] cfg_parity = cfg_enc_group[EGR_E_LSB+:OEC_E_W];
  wire                      cfg_enable = cfg_enc_group[EGR_ENABLE_LSB];
  wire                      cfg_code = cfg_enc_group[EGR_CODE_LSB];

  // settings in force
  reg                       enable_q;
  reg  [       OEC_G_W-1:0] size_q;
  reg  [       OEC_E_W-1:0] parity_q;
  reg                       code_q;
  reg                       pending_q;

  // open group and the sealed group awaiting its parity
  reg  [       OEC_G_W-1:0] count_q;
  reg                       block_q;
  reg  [       OEC_G_W-1:0] sealed_size_q;
  reg                       sealed_two_q;
  reg                       sealed_code_q;
  reg                       parity_sent_q;
  reg  [CODEWORD_TAG_W-1:0] tag_q;
  reg                       start_q;

  wire                      data_good;
  wire                      parity_good;
  wire                      seal;
  wire                      update;
  wire                      release_input;
  wire                      last_parity;
  wire [   GROUP_TAG_W-1:0] data_tag;
  wire [   GROUP_TAG_W-1:0] parity_tag;

  assign commit_tag = tag_q;
  assign out_member = port_tag[TAG_MEMBER];
  assign out_index = port_tag[TAG_INDEX_LSB+:OEC_INDEX_W];
  assign readout_start = start_q;
  assign parity_size = sealed_size_q;
  assign parity_two = sealed_two_q;
  assign parity_code = sealed_code_q;

  // While the input is blocked, only parity payloads reach it.
  assign data_good = payload_good && !block_q;
  assign parity_good = payload_good && block_q;
  assign seal = data_good && enable_q && (count_q == size_q - 1'b1);

  // A new setting applies at a payload boundary of the input, after the
  // payload whose last beat is accepted on the same edge.
  assign update = (pending_q || cfg_enc_group_write) && (!payload_open || payload_end);
  assign code_next = update ? cfg_code : code_q;

  // The block ends when the codeword of the last parity payload is formed.
  assign release_input = frame_done && tag_q[ENC_TUSER_LAST_PARITY];
  assign input_block_next = seal || (block_q && !release_input);

  assign last_parity = (parity_sent_q == sealed_two_q);
  assign data_tag = enable_q ? {count_q, seal, 1'b1, {ENC_TUSER_W{1'b0}}} : {GROUP_TAG_W{1'b0}};
  assign parity_tag = {{(GROUP_TAG_W - ENC_TUSER_W) {1'b0}}, last_parity, 1'b1};

  // settings and group count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      size_q    <= {OEC_G_W{1'b0}};
      parity_q  <= {OEC_E_W{1'b0}};
      code_q    <= 1'b0;
      pending_q <= 1'b0;
      count_q   <= {OEC_G_W{1'b0}};
    end else begin
      pending_q <= (pending_q || cfg_enc_group_write) && !update;
      if (update) begin
        enable_q <= cfg_enable;
        size_q   <= cfg_size;
        parity_q <= cfg_parity;
        code_q   <= cfg_code;
        count_q  <= {OEC_G_W{1'b0}};
      end else if (data_good && enable_q) begin
        count_q <= seal ? {OEC_G_W{1'b0}} : count_q + 1'b1;
      end
    end
  end

  // sealed group, input block and parity payload count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q       <= 1'b0;
      sealed_size_q <= {OEC_G_W{1'b0}};
      sealed_two_q  <= 1'b0;
      sealed_code_q <= 1'b0;
      parity_sent_q <= 1'b0;
      start_q       <= 1'b0;
    end else begin
      block_q <= input_block_next;
      start_q <= out_transfer && out_last && port_tag[TAG_MEMBER] && port_tag[TAG_LAST_DATA];
      if (seal) begin
        sealed_size_q <= size_q;
        sealed_two_q  <= (parity_q == E_TWO);
        sealed_code_q <= code_q;
        parity_sent_q <= 1'b0;
      end else if (parity_good) begin
        parity_sent_q <= 1'b1;
      end
    end
  end

  // tag of the payload on its way to a codeword buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= {CODEWORD_TAG_W{1'b0}};
    end else if (payload_good) begin
      tag_q <= {payload_code, block_q ? parity_tag : data_tag};
    end
  end

endmodule

`default_nettype wire
