// Stand-in for the ASAP7 fakeram macro in proofs, with free read data.
module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  (* anyseq *) logic [27:0] free_data;

  assign rd_out = free_data;

endmodule
