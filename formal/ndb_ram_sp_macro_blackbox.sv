// Single-port RAM macro select, empty for the proofs

(* blackbox *)
module ndb_ram_sp_macro #(
    parameter int KIND   = 0,
    parameter int WIDTH  = 256,
    parameter int ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
endmodule
