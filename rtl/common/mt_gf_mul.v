`default_nettype none

// GF(2^8) product, field polynomial x^8 + x^4 + x^3 + x^2 + 1
module mt_gf_mul (
    a,
    b,
    p
);

  localparam SYM_W = 8;
  localparam [SYM_W:0] FIELD_POLY = 9'h11D;

  input wire [SYM_W-1:0] a;
  input wire [SYM_W-1:0] b;
  output wire [SYM_W-1:0] p;

  // partial products a * x^k, reduced as they are formed
  wire [SYM_W-1:0] a_x0 = a;
  wire [SYM_W-1:0] a_x1 = {a_x0[6:0], 1'b0} ^ (a_x0[7] ? FIELD_POLY[7:0] : 8'h00);
  wire [SYM_W-1:0] a_x2 = {a_x1[6:0], 1'b0} ^ (a_x1[7] ? FIELD_POLY[7:0] : 8'h00);
  wire [SYM_W-1:0] a_x3 = {a_x2[6:0], 1'b0} ^ (a_x2[7] ? FIELD_POLY[7:0] : 8'h00);
  wire [SYM_W-1:0] a_x4 = {a_x3[6:0], 1'b0} ^ (a_x3[7] ? FIELD_POLY[7:0] : 8'h00);
  wire [SYM_W-1:0] a_x5 = {a_x4[6:0], 1'b0} ^ (a_x4[7] ? FIELD_POLY[7:0] : 8'h00);
  wire [SYM_W-1:0] a_x6 = {a_x5[6:0], 1'b0} ^ (a_x5[7] ? FIELD_POLY[7:0] : 8'h00);
  wire [SYM_W-1:0] a_x7 = {a_x6[6:0], 1'b0} ^ (a_x6[7] ? FIELD_POLY[7:0] : 8'h00);

  assign p = ({SYM_W{b[0]}} & a_x0) ^ ({SYM_W{b[1]}} & a_x1) ^ ({SYM_W{b[2]}} & a_x2) ^
      ({SYM_W{b[3]}} & a_x3) ^ ({SYM_W{b[4]}} & a_x4) ^ ({SYM_W{b[5]}} & a_x5) ^
      ({SYM_W{b[6]}} & a_x6) ^ ({SYM_W{b[7]}} & a_x7);

endmodule

`default_nettype wire
