`default_nettype none

module mt_eb_formal #(
    parameter int WIDTH = 4,
    parameter bit EAGER_LOAD = 1'b0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_stop,
    input wire             track_pick
);

  localparam logic [1:0] CAPACITY = 2'd2;

  logic             in_stop;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             in_transfer;
  logic             out_transfer;

  logic             started_q;
  logic [      1:0] count_q;
  logic             in_retry_q;
  logic [WIDTH-1:0] in_data_q;
  logic             out_retry_q;
  logic [WIDTH-1:0] out_data_q;
  logic             tracking_q;
  logic [WIDTH-1:0] tracked_data_q;
  logic [      1:0] ahead_q;

  mt_eb #(
      .WIDTH(WIDTH),
      .EAGER_LOAD(EAGER_LOAD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_stop(in_stop),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_stop(out_stop),
      .out_data(out_data)
  );

  assign in_transfer  = in_valid && !in_stop;
  assign out_transfer = out_valid && !out_stop;

  // reset in the first cycle
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // the sender holds valid and data in retry
  always @(*) begin
    if (rst_n && in_retry_q) begin
      assume (in_valid && in_data == in_data_q);
    end
  end

  // occupancy and last-cycle history
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      in_retry_q  <= 1'b0;
      out_retry_q <= 1'b0;
    end else begin
      count_q     <= count_q + 2'(in_transfer) - 2'(out_transfer);
      in_retry_q  <= in_valid && in_stop;
      out_retry_q <= out_valid && out_stop;
    end
  end

  always @(posedge clk) begin
    in_data_q  <= in_data;
    out_data_q <= out_data;
  end

  // One word, picked freely among those that enter, is followed through the
  // buffer with a count of the words still ahead of it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (tracking_q) begin
      if (out_transfer) begin
        if (ahead_q == 0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 2'd1;
        end
      end
    end else if (in_transfer && track_pick) begin
      tracking_q     <= 1'b1;
      tracked_data_q <= in_data;
      ahead_q        <= count_q - 2'(out_transfer);
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      a_capacity : assert (count_q <= CAPACITY);
      a_no_duplicate : assert (!out_valid || count_q != 0);
      a_no_loss : assert (count_q == 0 || out_valid);
      a_stop_only_full : assert (!in_stop || count_q == CAPACITY);
      a_retry_holds : assert (!out_retry_q || (out_valid && out_data == out_data_q));
      a_tracked_inside : assert (!tracking_q || ahead_q < count_q);
      a_order :
      assert (!(tracking_q && out_transfer && ahead_q == 0) || out_data == tracked_data_q);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n) begin
      c_full : cover (count_q == CAPACITY && out_retry_q);
      c_tracked_out : cover (tracking_q && ahead_q == 1 && count_q == CAPACITY && out_transfer);
      c_pass_while_full : cover (count_q == CAPACITY && out_transfer && in_retry_q);
    end
  end

endmodule

`default_nettype wire
