// Simulation model of the ASAP7 256x32 one-port SRAM macro.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem_q[256];

  // A write also puts the written word on rd_out. The platform's Liberty file does not say what the
  // output does on a write, so the wrapper keeps its own copy of the last read.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
        rd_out <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
