// =============================================================================
// crossing.v : three instances, one gate chain between two of them
// =============================================================================

module leaf (
    input  clk,
    input  d,
    output q
);
  DFFHQNx1_ASAP7_75t_R r (.CLK(clk), .D(d), .QN(q));
endmodule

module mid (
    input  a,
    output y
);
  wire w;
  INVx1_ASAP7_75t_R g1 (.A(a), .Y(w));
  INVx1_ASAP7_75t_R g2 (.A(w), .Y(y));
endmodule

module top (
    input  clk,
    input  din,
    output dout
);
  wire a_q, b_in, b_out, c_q;
  leaf u_a (.clk(clk), .d(din), .q(a_q));
  INVx1_ASAP7_75t_R t1 (.A(a_q), .Y(b_in));
  mid u_b (.a(b_in), .y(b_out));
  leaf u_c (.clk(clk), .d(b_out), .q(c_q));
  leaf u_d (.clk(clk), .d(c_q), .q(dout));
endmodule
