`default_nettype none

module mt_enc #(
    parameter DATA_W = 64,
    parameter KEEP_W = 8
) (
    clk,
    rst_n,
    cfg_enc_group,
    cfg_enc_group_write,
    s_axis_enc_tvalid,
    s_axis_enc_tready,
    s_axis_enc_tdata,
    s_axis_enc_tkeep,
    s_axis_enc_tlast,
    m_axis_enc_tvalid,
    m_axis_enc_tready,
    m_axis_enc_tdata,
    m_axis_enc_tkeep,
    m_axis_enc_tlast,
    m_axis_enc_tuser,
    enc_error
);

  `include "mt_params.vh"

  localparam INDEX_W = 10;
  localparam BUFFERS = 2;
  localparam BUFFER_DEPTH = 576;
  localparam CODEWORD_TAG_W = ENC_TUSER_W + 3 + OEC_INDEX_W;
  localparam TAG_CODE = CODEWORD_TAG_W - 1;

  input wire clk;
  input wire rst_n;

  input wire [EGR_W-1:0] cfg_enc_group;
  input wire cfg_enc_group_write;

  input wire s_axis_enc_tvalid;
  output wire s_axis_enc_tready;
  input wire [DATA_W-1:0] s_axis_enc_tdata;
  input wire [KEEP_W-1:0] s_axis_enc_tkeep;
  input wire s_axis_enc_tlast;

  output wire m_axis_enc_tvalid;
  input wire m_axis_enc_tready;
  output wire [DATA_W-1:0] m_axis_enc_tdata;
  output wire [KEEP_W-1:0] m_axis_enc_tkeep;
  output wire m_axis_enc_tlast;
  output wire [ENC_TUSER_W-1:0] m_axis_enc_tuser;

  output wire enc_error;

  // buffer ownership
  reg  [       BUFFERS-1:0] full_q;
  reg                       write_buffer_q;
  reg                       read_buffer_q;
  reg                       data_buffer_q;
  reg  [CODEWORD_TAG_W-1:0] buffer_tag_q     [0:BUFFERS-1];

  wire                      beat_valid;
  wire [       INDEX_W-1:0] beat_index;
  wire [        DATA_W-1:0] beat_word;
  wire                      beat_code;
  wire                      write_valid;
  wire [       INDEX_W-1:0] write_addr;
  wire [        DATA_W-1:0] write_data;
  wire                      frame_done;
  wire                      read_enable;
  wire [       INDEX_W-1:0] read_addr;
  wire                      read_last;
  wire [        DATA_W-1:0] read_data;
  wire [        DATA_W-1:0] ram_rdata        [0:BUFFERS-1];

  // write groups
  wire                      input_block_next;
  wire                      payload_end;
  wire                      payload_good;
  wire                      payload_open;
  wire                      payload_code;
  wire                      code_next;
  wire                      parity_valid;
  wire                      parity_ready;
  wire [        DATA_W-1:0] parity_data;
  wire                      parity_last;
  wire [CODEWORD_TAG_W-1:0] commit_tag;
  wire [CODEWORD_TAG_W-1:0] port_tag;
  wire                      out_transfer;
  wire                      out_member;
  wire [   OEC_INDEX_W-1:0] out_index;
  wire                      readout_start;
  wire [       OEC_G_W-1:0] parity_size;
  wire                      parity_two;
  wire                      parity_code;

  assign out_transfer = m_axis_enc_tvalid && m_axis_enc_tready;
  // The port data register has no reset, so the sideband is gated like tlast.
  assign m_axis_enc_tuser = m_axis_enc_tvalid ? port_tag[ENC_TUSER_W-1:0] : {ENC_TUSER_W{1'b0}};

  mt_enc_in #(
      .DATA_W (DATA_W),
      .KEEP_W (KEEP_W),
      .INDEX_W(INDEX_W)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_enc_tvalid(s_axis_enc_tvalid),
      .s_axis_enc_tready(s_axis_enc_tready),
      .s_axis_enc_tdata(s_axis_enc_tdata),
      .s_axis_enc_tkeep(s_axis_enc_tkeep),
      .s_axis_enc_tlast(s_axis_enc_tlast),
      .buffer_free(!full_q[write_buffer_q]),
      .frame_done(frame_done),
      .input_block_next(input_block_next),
      .code_next(code_next),
      .parity_code(parity_code),
      .parity_valid(parity_valid),
      .parity_ready(parity_ready),
      .parity_data(parity_data),
      .parity_last(parity_last),
      .payload_end(payload_end),
      .payload_good(payload_good),
      .payload_open(payload_open),
      .payload_code(payload_code),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_word(beat_word),
      .beat_code(beat_code),
      .enc_error(enc_error)
  );

  mt_enc_acc #(
      .DATA_W (DATA_W),
      .INDEX_W(INDEX_W)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_word(beat_word),
      .beat_code(beat_code),
      .write_valid(write_valid),
      .write_addr(write_addr),
      .write_data(write_data),
      .frame_done(frame_done)
  );

  mt_enc_out #(
      .DATA_W (DATA_W),
      .KEEP_W (KEEP_W),
      .INDEX_W(INDEX_W),
      .TAG_W  (CODEWORD_TAG_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .codeword_ready(full_q[read_buffer_q]),
      .read_enable(read_enable),
      .read_addr(read_addr),
      .read_last(read_last),
      .read_data(read_data),
      .read_tag(buffer_tag_q[read_buffer_q]),
      .m_axis_enc_tvalid(m_axis_enc_tvalid),
      .m_axis_enc_tready(m_axis_enc_tready),
      .m_axis_enc_tdata(m_axis_enc_tdata),
      .m_axis_enc_tkeep(m_axis_enc_tkeep),
      .m_axis_enc_tlast(m_axis_enc_tlast),
      .port_tag(port_tag)
  );

  mt_enc_grp u_grp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_enc_group(cfg_enc_group),
      .cfg_enc_group_write(cfg_enc_group_write),
      .payload_end(payload_end),
      .payload_good(payload_good),
      .payload_open(payload_open),
      .payload_code(payload_code),
      .input_block_next(input_block_next),
      .code_next(code_next),
      .frame_done(frame_done),
      .commit_tag(commit_tag),
      .out_transfer(out_transfer),
      .out_last(m_axis_enc_tlast),
      .port_tag(port_tag),
      .out_member(out_member),
      .out_index(out_index),
      .readout_start(readout_start),
      .parity_size(parity_size),
      .parity_two(parity_two),
      .parity_code(parity_code)
  );

  mt_enc_sum #(
      .DATA_W (DATA_W),
      .INDEX_W(INDEX_W)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .out_transfer(out_transfer),
      .out_last(m_axis_enc_tlast),
      .out_member(out_member),
      .out_index(out_index),
      .out_code(port_tag[TAG_CODE]),
      .out_word(m_axis_enc_tdata),
      .readout_start(readout_start),
      .parity_size(parity_size),
      .parity_two(parity_two),
      .parity_code(parity_code),
      .parity_valid(parity_valid),
      .parity_ready(parity_ready),
      .parity_data(parity_data),
      .parity_last(parity_last)
  );

  // A buffer fills while it is not full and drains once it is. The writer
  // moves on when the parity is in, the reader when it has issued the last read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q         <= {BUFFERS{1'b0}};
      write_buffer_q <= 1'b0;
      read_buffer_q  <= 1'b0;
    end else begin
      if (frame_done) begin
        full_q[write_buffer_q] <= 1'b1;
        write_buffer_q         <= !write_buffer_q;
      end
      if (read_enable && read_last) begin
        full_q[read_buffer_q] <= 1'b0;
        read_buffer_q         <= !read_buffer_q;
      end
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      data_buffer_q <= read_buffer_q;
    end
    if (frame_done) begin
      buffer_tag_q[write_buffer_q] <= commit_tag;
    end
  end

  assign read_data = ram_rdata[data_buffer_q];

  // codeword buffers, parity from word 528 (code A) or 516 (code B) to 575
  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      wire reading = full_q[buffer];
      wire read_here = read_enable && (read_buffer_q == buffer);
      wire write_here = write_valid && (write_buffer_q == buffer);

      mt_ram_sp #(
          .WIDTH(DATA_W),
          .DEPTH(BUFFER_DEPTH)
      ) u_ram (
          .clk(clk),
          .ce(reading ? read_here : write_here),
          .we(!reading),
          .addr(reading ? read_addr : write_addr),
          .wdata(write_data),
          .rdata(ram_rdata[buffer])
      );
    end
  endgenerate

endmodule

`default_nettype wire
