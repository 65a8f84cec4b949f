// SECDED encoder and decoder with free outputs for the proofs

module pb_secded_enc
  import pb_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = pb_secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic               i_poison,
    output logic [CHECK_W-1:0] o_check
);
endmodule

module pb_secded_dec
  import pb_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = pb_secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic [CHECK_W-1:0] o_syndrome,
    output logic               o_single,
    output logic               o_double,
    output logic               o_poison
);
endmodule
