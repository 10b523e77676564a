// Free-output proof model of the fakeram7_64x256 macro.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // The read data is left undriven, so the proof takes a free word in every
  // cycle, which covers whatever the macro could hold.

endmodule
