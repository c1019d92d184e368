`default_nettype none

module mt_sbuf_llr (
    clk,
    rst_n,
    det_lrd_req_valid,
    det_lrd_req_stop,
    det_lrd_req_data,
    sbf_dlrd_rsp_valid,
    sbf_dlrd_rsp_stop,
    sbf_dlrd_rsp_data,
    det_lwr_valid,
    det_lwr_stop,
    det_lwr_data,
    dec_lrd_req_valid,
    dec_lrd_req_stop,
    dec_lrd_req_data,
    sbf_clrd_rsp_valid,
    sbf_clrd_rsp_stop,
    sbf_clrd_rsp_data,
    dec_lwr_valid,
    dec_lwr_stop,
    dec_lwr_data
);

  parameter NUM_SLOTS = 6;

  `include "mt_params.vh"

  localparam DEPTH = NUM_SLOTS * BLOCKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] SLOT_STRIDE = BLOCKS;

  input wire clk;
  input wire rst_n;
  input wire det_lrd_req_valid;
  output wire det_lrd_req_stop;
  input wire [BA_REQ_W-1:0] det_lrd_req_data;
  output wire sbf_dlrd_rsp_valid;
  input wire sbf_dlrd_rsp_stop;
  output wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  input wire det_lwr_valid;
  output wire det_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] det_lwr_data;
  input wire dec_lrd_req_valid;
  output wire dec_lrd_req_stop;
  input wire [BA_REQ_W-1:0] dec_lrd_req_data;
  output wire sbf_clrd_rsp_valid;
  input wire sbf_clrd_rsp_stop;
  output wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  input wire dec_lwr_valid;
  output wire dec_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] dec_lwr_data;

  localparam ADDRS_W = NUM_BANKS * ADDR_W;
  localparam DET_DEPTH = 3;
  localparam DEC_DEPTH = 3;
  localparam DET_COUNT_W = $clog2(DET_DEPTH + 1);
  localparam DET_PTR_W = $clog2(DET_DEPTH);
  localparam DEC_PTR_W = $clog2(DEC_DEPTH);
  localparam AHEAD_W = $clog2(DEC_DEPTH + 1);
  localparam RANK_W = AHEAD_W + 1;

  // queued access
  localparam ENTRY_EN_LSB = 0;
  localparam ENTRY_ADDR_LSB = ENTRY_EN_LSB + NUM_BANKS;
  localparam ENTRY_WRITE_BIT = ENTRY_ADDR_LSB + ADDRS_W;
  localparam ENTRY_DATA_LSB = ENTRY_WRITE_BIT + 1;
  localparam ENTRY_W = ENTRY_DATA_LSB + LLR_BANKS_W;
  localparam KEY_W = ENTRY_DATA_LSB;

  reg                            det_read_q;
  reg                            dec_read_q;
  reg  [          NUM_BANKS-1:0] read_enable_q;

  wire [            ENTRY_W-1:0] det_read_entry;
  wire [            ENTRY_W-1:0] det_write_entry;
  wire [            ENTRY_W-1:0] dec_read_entry;
  wire [            ENTRY_W-1:0] dec_write_entry;
  wire [            AHEAD_W-1:0] det_read_ahead;
  wire [            AHEAD_W-1:0] det_write_ahead;
  wire                           dec_read_push;
  wire [            AHEAD_W-1:0] dec_kept;
  wire [            AHEAD_W-1:0] no_ahead;
  wire [        DET_COUNT_W-1:0] det_count;
  wire [            AHEAD_W-1:0] dec_count;
  wire [            ENTRY_W-1:0] det_head;
  wire [            AHEAD_W-1:0] det_ahead;
  wire [          DET_PTR_W-1:0] det_head_index;
  wire [          DET_DEPTH-1:0] det_first_load;
  wire [          DET_DEPTH-1:0] det_second_load;
  wire [          DEC_PTR_W-1:0] dec_head_index;
  wire [            ENTRY_W-1:0] dec_head;
  wire [          DEC_DEPTH-1:0] dec_first_load;
  wire [          DEC_DEPTH-1:0] dec_second_load;
  // verilator lint_off UNUSEDSIGNAL
  wire [  DET_DEPTH*ENTRY_W-1:0] det_entries;
  wire [            AHEAD_W-1:0] dec_head_ahead;
  wire [  DEC_DEPTH*ENTRY_W-1:0] dec_entries;
  // verilator lint_on UNUSEDSIGNAL

  wire [DET_DEPTH*DEC_DEPTH-1:0] clash_table;
  reg  [          DEC_DEPTH-1:0] head_clash;
  wire [          DEC_DEPTH-1:0] clash;
  wire                           det_blocked;
  wire                           det_serve;
  wire                           dec_serve;
  wire [            ENTRY_W-1:0] access;
  wire                           write;
  wire [          NUM_BANKS-1:0] enable;
  wire [        LLR_BANKS_W-1:0] read_data;
  // verilator lint_off UNUSEDSIGNAL
  wire                           det_rsp_in_stop;
  wire                           dec_rsp_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  // bank addresses of a request
  function [ADDRS_W-1:0] bank_addresses;
    input [BA_REQ_W-1:0] request;
    integer index;
    reg [ADDR_W-1:0] base;
    begin
      base = {{(ADDR_W - SLOT_W) {1'b0}}, request[BA_SLOT_LSB+:SLOT_W]} * SLOT_STRIDE;
      for (index = 0; index < NUM_BANKS; index = index + 1) begin
        bank_addresses[index*ADDR_W+:ADDR_W] = base +
            {{(ADDR_W - BLOCK_W) {1'b0}}, request[BA_BLOCKS_LSB+index*BLOCK_W+:BLOCK_W]};
      end
    end
  endfunction

  // two accesses that must keep their order
  function clashes;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] second;
    integer index;
    begin
      clashes = 1'b0;
      for (index = 0; index < NUM_BANKS; index = index + 1) begin
        if (first[ENTRY_EN_LSB+index] && second[ENTRY_EN_LSB+index] &&
            (first[ENTRY_ADDR_LSB+index*ADDR_W+:ADDR_W] ==
             second[ENTRY_ADDR_LSB+index*ADDR_W+:ADDR_W])) begin
          clashes = first[ENTRY_WRITE_BIT] || second[ENTRY_WRITE_BIT];
        end
      end
    end
  endfunction

  assign det_read_entry = {
    {LLR_BANKS_W{1'b0}},
    1'b0,
    bank_addresses(det_lrd_req_data),
    det_lrd_req_data[BA_EN_LSB+:NUM_BANKS]
  };
  assign det_write_entry = {
    det_lwr_data[BA_REQ_W+:LLR_BANKS_W],
    1'b1,
    bank_addresses(det_lwr_data[BA_REQ_W-1:0]),
    det_lwr_data[BA_EN_LSB+:NUM_BANKS]
  };
  assign dec_read_entry = {
    {LLR_BANKS_W{1'b0}},
    1'b0,
    bank_addresses(dec_lrd_req_data),
    dec_lrd_req_data[BA_EN_LSB+:NUM_BANKS]
  };
  assign dec_write_entry = {
    dec_lwr_data[BA_REQ_W+:LLR_BANKS_W],
    1'b1,
    bank_addresses(dec_lwr_data[BA_REQ_W-1:0]),
    dec_lwr_data[BA_EN_LSB+:NUM_BANKS]
  };

  // Order of the accesses taken in one cycle: reads before writes, and the
  // detector before the decoder. A detector entry counts the decoder entries
  // older than itself, and only those can hold it back.
  assign dec_read_push = dec_lrd_req_valid && !dec_lrd_req_stop;
  assign dec_kept = dec_count - {{(AHEAD_W - 1) {1'b0}}, dec_serve};
  assign det_read_ahead = dec_kept;
  assign det_write_ahead = dec_kept + {{(AHEAD_W - 1) {1'b0}}, dec_read_push};

  mt_sbuf_queue #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (DET_DEPTH),
      .PORTS  (2),
      .AHEAD_W(AHEAD_W)
  ) u_det_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (det_lrd_req_valid),
      .first_stop  (det_lrd_req_stop),
      .first_data  (det_read_entry),
      .first_ahead (det_read_ahead),
      .second_valid(det_lwr_valid),
      .second_stop (det_lwr_stop),
      .second_data (det_write_entry),
      .second_ahead(det_write_ahead),
      .count       (det_count),
      .head_index  (det_head_index),
      .head        (det_head),
      .head_ahead  (det_ahead),
      .entries     (det_entries),
      .first_load  (det_first_load),
      .second_load (det_second_load),
      .ahead_step  (dec_serve),
      .pop         (det_serve)
  );

  assign no_ahead = {AHEAD_W{1'b0}};

  mt_sbuf_queue #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (DEC_DEPTH),
      .PORTS  (2),
      .AHEAD_W(AHEAD_W)
  ) u_dec_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (dec_lrd_req_valid),
      .first_stop  (dec_lrd_req_stop),
      .first_data  (dec_read_entry),
      .first_ahead (no_ahead),
      .second_valid(dec_lwr_valid),
      .second_stop (dec_lwr_stop),
      .second_data (dec_write_entry),
      .second_ahead(no_ahead),
      .count       (dec_count),
      .head_index  (dec_head_index),
      .head        (dec_head),
      .head_ahead  (dec_head_ahead),
      .entries     (dec_entries),
      .first_load  (dec_first_load),
      .second_load (dec_second_load),
      .ahead_step  (1'b0),
      .pop         (dec_serve)
  );

  // Clash table of every detector entry against every decoder entry. A pair is
  // compared when either entry is written, so the arbitration reads one flag of
  // the detector head instead of comparing its addresses in the cycle that
  // drives the bank addresses. The new requests are compared before the pushes
  // are known, and the pushes only pick the results.
  wire read_read_clash = clashes(det_read_entry[KEY_W-1:0], dec_read_entry[KEY_W-1:0]);
  wire read_write_clash = clashes(det_read_entry[KEY_W-1:0], dec_write_entry[KEY_W-1:0]);
  wire write_read_clash = clashes(det_write_entry[KEY_W-1:0], dec_read_entry[KEY_W-1:0]);
  wire write_write_clash = clashes(det_write_entry[KEY_W-1:0], dec_write_entry[KEY_W-1:0]);

  genvar det_index;
  genvar dec_index;
  generate
    for (det_index = 0; det_index < DET_DEPTH; det_index = det_index + 1) begin : g_clash_row
      wire [KEY_W-1:0] det_key = det_entries[det_index*ENTRY_W+:KEY_W];
      wire held_read_clash = clashes(det_key, dec_read_entry[KEY_W-1:0]);
      wire held_write_clash = clashes(det_key, dec_write_entry[KEY_W-1:0]);

      for (dec_index = 0; dec_index < DEC_DEPTH; dec_index = dec_index + 1) begin : g_pair
        wire [KEY_W-1:0] dec_key = dec_entries[dec_index*ENTRY_W+:KEY_W];
        wire read_held_clash = clashes(det_read_entry[KEY_W-1:0], dec_key);
        wire write_held_clash = clashes(det_write_entry[KEY_W-1:0], dec_key);
        wire dec_first = dec_first_load[dec_index];
        wire dec_second = dec_second_load[dec_index];

        reg clash_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            clash_q <= 1'b0;
          end else if (det_first_load[det_index]) begin
            clash_q <= dec_first ? read_read_clash : dec_second ? read_write_clash :
                read_held_clash;
          end else if (det_second_load[det_index]) begin
            clash_q <= dec_first ? write_read_clash : dec_second ? write_write_clash :
                write_held_clash;
          end else if (dec_first) begin
            clash_q <= held_read_clash;
          end else if (dec_second) begin
            clash_q <= held_write_clash;
          end
        end

        assign clash_table[det_index*DEC_DEPTH+dec_index] = clash_q;
      end
    end
  endgenerate

  integer row;
  always @(*) begin
    head_clash = {DEC_DEPTH{1'b0}};
    for (row = 0; row < DET_DEPTH; row = row + 1) begin
      if (det_head_index == row[DET_PTR_W-1:0]) begin
        head_clash = clash_table[row*DEC_DEPTH+:DEC_DEPTH];
      end
    end
  end

  // detector first, unless an older decoder access to the same word waits
  genvar older;
  generate
    for (older = 0; older < DEC_DEPTH; older = older + 1) begin : g_clash
      localparam [RANK_W-1:0] POSITION = older;
      localparam [RANK_W-1:0] WRAPPED = older + DEC_DEPTH;

      wire [RANK_W-1:0] head_position = {{(RANK_W - DEC_PTR_W) {1'b0}}, dec_head_index};
      wire [RANK_W-1:0] rank = (POSITION >= head_position) ?
          POSITION - head_position : WRAPPED - head_position;

      assign clash[older] = (rank < {1'b0, det_ahead}) && head_clash[older];
    end
  endgenerate

  assign det_blocked = |clash;
  assign det_serve = (det_count != {DET_COUNT_W{1'b0}}) && !det_blocked;
  assign dec_serve = !det_serve && (dec_count != {AHEAD_W{1'b0}});

  // the one access of this cycle
  assign access = det_serve ? det_head : dec_head;
  assign write = access[ENTRY_WRITE_BIT];
  assign enable = (det_serve || dec_serve) ? access[ENTRY_EN_LSB+:NUM_BANKS] : {NUM_BANKS{1'b0}};

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire [LLR_WORD_W-1:0] rdata;

      mt_ram_sp #(
          .WIDTH(LLR_WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (enable[bank]),
          .we   (write),
          .addr (access[ENTRY_ADDR_LSB+bank*ADDR_W+:ADDR_W]),
          .wdata(access[ENTRY_DATA_LSB+bank*LLR_WORD_W+:LLR_WORD_W]),
          .rdata(rdata)
      );

      // banks not read return zero
      assign read_data[bank*LLR_WORD_W+:LLR_WORD_W] = read_enable_q[bank] ? rdata :
          {LLR_WORD_W{1'b0}};
    end
  endgenerate

  // responses one cycle after the read, to the requester that asked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_read_q    <= 1'b0;
      dec_read_q    <= 1'b0;
      read_enable_q <= {NUM_BANKS{1'b0}};
    end else begin
      det_read_q    <= det_serve && !write;
      dec_read_q    <= dec_serve && !write;
      read_enable_q <= write ? {NUM_BANKS{1'b0}} : enable;
    end
  end

  mt_eb #(
      .WIDTH(LLR_BANKS_W)
  ) u_det_rsp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (det_read_q),
      .in_stop  (det_rsp_in_stop),
      .in_data  (read_data),
      .out_valid(sbf_dlrd_rsp_valid),
      .out_stop (sbf_dlrd_rsp_stop),
      .out_data (sbf_dlrd_rsp_data)
  );

  mt_eb #(
      .WIDTH(LLR_BANKS_W)
  ) u_dec_rsp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_read_q),
      .in_stop  (dec_rsp_in_stop),
      .in_data  (read_data),
      .out_valid(sbf_clrd_rsp_valid),
      .out_stop (sbf_clrd_rsp_stop),
      .out_data (sbf_clrd_rsp_data)
  );

endmodule

`default_nettype wire
