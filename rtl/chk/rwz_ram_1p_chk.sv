// Assertions on the one-port RAM wrapper.
module rwz_ram_1p_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  // ACCESS
  a_addr_in_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH));

endmodule
