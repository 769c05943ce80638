// Layout top of lst_expand_par at the reduced layout size, with the seed coefficients in flops.
module lst_expand_par_layout
  import lst_pkg::*;
#(
    localparam lst_cfg_t    CFG     = CFG_LAYOUT,
    localparam int unsigned WAYS    = CFG.proj_ways,
    localparam int unsigned COEFS   = $bits(lst_seed_coef_t) / COEF_W,
    localparam int unsigned COEF_AW = $clog2(COEFS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // COEFFICIENT LOAD
    input logic                coef_write,
    input logic  [COEF_AW-1:0] coef_addr,
    input coef_t               coef_data,

    input  logic         [WAYS-1:0] in_valid,
    output logic         [WAYS-1:0] in_ready,
    input  lst_triplet_t [WAYS-1:0] in,

    output logic      [WAYS-1:0] out_valid,
    input  logic      [WAYS-1:0] out_ready,
    output lst_trip_t [WAYS-1:0] out
);

  // The coefficients come from the engine's table register, one per word
  lst_seed_coef_t coef;

  lst_layout_reg #(
      .WIDTH ($bits(coef)),
      .WORD_W(COEF_W)
  ) u_coef (
      .clk  (clk),
      .rst_n(rst_n),
      .write(coef_write),
      .addr (coef_addr),
      .data (coef_data),
      .q    (coef)
  );

  lst_expand_par #(
      .CFG (CFG),
      .WAYS(WAYS)
  ) u_expand_par (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .coef     (coef),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in       (in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out)
  );

endmodule
