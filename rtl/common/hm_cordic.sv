// Pipelined CORDIC, vectoring or rotation

module hm_cordic #(
    parameter  int unsigned Width      = 18,
    parameter  int unsigned Stages     = 16,
    parameter  bit          Vectoring  = 1'b1,
    parameter  type         T          = logic,
    localparam int unsigned OutWidth   = Width + 2,
    localparam int unsigned AngleWidth = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  T                             in_user_i,
    input  logic signed [     Width-1:0] x_i,
    input  logic signed [     Width-1:0] y_i,
    input  logic signed [AngleWidth-1:0] z_i,
    output logic                         out_valid_o,
    output T                             out_user_o,
    output logic signed [  OutWidth-1:0] x_o,
    output logic signed [  OutWidth-1:0] y_o,
    output logic signed [AngleWidth-1:0] z_o
);

  // Fix the mode of the shared core. Synthesis drops the mode registers, which only carry a
  // constant here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_rotate;
  /* verilator lint_on UNUSEDSIGNAL */

  hm_cordic_core #(
      .Width (Width),
      .Stages(Stages),
      .T     (T)
  ) u_core (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_rotate_i (!Vectoring),
      .in_user_i   (in_user_i),
      .x_i         (x_i),
      .y_i         (y_i),
      .z_i         (z_i),
      .out_valid_o (out_valid_o),
      .out_rotate_o(out_rotate),
      .out_user_o  (out_user_o),
      .x_o         (x_o),
      .y_o         (y_o),
      .z_o         (z_o)
  );

endmodule
