`default_nettype none

module mt_eb_chk #(
    parameter int WIDTH = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_stop,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_stop,
    input wire [WIDTH-1:0] out_data
);

  localparam logic [1:0] CAPACITY = 2'd2;

  logic                in_transfer;
  logic                out_transfer;
  logic    [      1:0] count_q;
  logic    [WIDTH-1:0] expected_q   [CAPACITY];
  realtime             edge_time;

  assign in_transfer  = in_valid && !in_stop;
  assign out_transfer = out_valid && !out_stop;

  // channel rules on both sides
  mt_chan_chk #(
      .WIDTH(WIDTH),
      .DATA_KNOWN(1'b0)
  ) u_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .stop (in_stop),
      .data (in_data)
  );

  mt_chan_chk #(
      .WIDTH(WIDTH),
      .DATA_KNOWN(1'b0)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .stop (out_stop),
      .data (out_data)
  );

  // tracking fifo
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      if (out_transfer) begin
        a_no_duplicate :
        assert (count_q != 0)
        else $error("%m: output transfer from an empty buffer");
        a_order :
        assert (count_q == 0 || out_data === expected_q[0])
        else $error("%m: out_data %h, expected %h", out_data, expected_q[0]);
      end

      case ({
        in_transfer, out_transfer
      })
        2'b10: begin
          expected_q[count_q[0]] <= in_data;
          count_q <= count_q + 2'd1;
        end
        2'b01: begin
          expected_q[0] <= expected_q[1];
          count_q <= count_q - 2'd1;
        end
        2'b11: begin
          if (count_q == 2'd1) begin
            expected_q[0] <= in_data;
          end else begin
            expected_q[0] <= expected_q[1];
            expected_q[1] <= in_data;
          end
        end
        default: ;
      endcase
    end
  end

  // occupancy
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CAPACITY)
  else $error("%m: %0d words held", count_q);

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) count_q != 0 |-> out_valid)
  else $error("%m: a held word is not offered");

  a_valid_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count_q != 0)
  else $error("%m: out_valid with no word held");

  a_stop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_stop |-> count_q == CAPACITY)
  else $error("%m: in_stop with room left");

  // Outputs must come straight from flops, so they may change only at a rising
  // clock edge or under reset. This catches a combinational path when the
  // testbench moves the inputs away from the edge.
  always @(posedge clk) edge_time = $realtime;

  always @(in_stop or out_valid or out_data) begin
    if (rst_n === 1'b1 && $realtime != edge_time) begin
      $error("%m: in_stop, out_valid or out_data changed between clock edges");
    end
  end

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_q == CAPACITY);

  c_pass_while_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_q == CAPACITY && out_transfer);

endmodule

`default_nettype wire
