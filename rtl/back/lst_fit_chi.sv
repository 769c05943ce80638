// Weighted chi-square at the fitted parameters and the cut, six stages.
module lst_fit_chi
  import lst_pkg::*;
(
    input  logic                                    clk,
    input  logic [FIT_INPUTS-1:0][ RES_W-1:0]       res,
    // both active table copies
    input  logic [           1:0][LAYERS-1:0][15:0] w_phi,
    input  logic [           1:0][LAYERS-1:0][15:0] w_z,
    input  logic [           1:0][       4:0]       chi_shift,
    input  logic [           1:0][ CHI_W-1:0]       chi_cut,
    input  logic                                    tsel,
    output logic [     CHI_W-1:0]                   chi2,
    output logic                                    over_cut
);

  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned SQ_W = 2 * RES_W - 1;  // (-2^17)^2 needs 35 bits
  localparam int unsigned TERM_W = SQ_W + WEIGHT_W;
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned QUAD_W = TERM_W + 2;
  localparam int unsigned SUM_W = TERM_W + 4;
  localparam int unsigned PAIRS = FIT_INPUTS / 2;
  localparam int unsigned QUADS = FIT_INPUTS / 4;
  localparam int unsigned DELAY = 5;  // tsel from the input to the last stage

  logic signed [ 2*RES_W-1:0] square    [FIT_INPUTS];
  logic        [    SQ_W-1:0] sq        [FIT_INPUTS];
  logic        [  TERM_W-1:0] term      [FIT_INPUTS];
  logic        [  PAIR_W-1:0] pair_sum  [     PAIRS];
  logic        [  QUAD_W-1:0] quad_sum  [     QUADS];
  logic        [   SUM_W-1:0] total;
  logic        [   SUM_W-1:0] shifted;
  logic        [   CHI_W-1:0] chi2_next;
  logic        [WEIGHT_W-1:0] weight    [FIT_INPUTS];

  // bit k holds the table copy of stage k+1
  logic        [   DELAY-1:0] tsel_pipe;

  always_ff @(posedge clk) begin
    tsel_pipe <= {tsel_pipe[DELAY-2:0], tsel};
  end

  // SQUARES
  always_comb begin
    for (int i = 0; i < FIT_INPUTS; i++) begin
      square[i] = $signed(res[i]) * $signed(res[i]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FIT_INPUTS; i++) begin
      sq[i] <= square[i][SQ_W-1:0];
    end
  end

  // WEIGHTS
  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      weight[2*l]   = w_phi[tsel_pipe[0]][l];
      weight[2*l+1] = w_z[tsel_pipe[0]][l];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FIT_INPUTS; i++) begin
      term[i] <= TERM_W'(weight[i]) * TERM_W'(sq[i]);
    end
  end

  // ADDER TREE
  always_ff @(posedge clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      pair_sum[k] <= PAIR_W'(term[2*k]) + PAIR_W'(term[2*k+1]);
    end
    for (int k = 0; k < QUADS; k++) begin
      quad_sum[k] <= QUAD_W'(pair_sum[2*k]) + QUAD_W'(pair_sum[2*k+1]);
    end
    total <= SUM_W'(quad_sum[0]) + SUM_W'(quad_sum[1]) + SUM_W'(quad_sum[2]);
  end

  // SHIFT, SATURATION AND CUT
  assign shifted   = total >> chi_shift[tsel_pipe[DELAY-1]];
  assign chi2_next = (shifted > SUM_W'({CHI_W{1'b1}})) ? '1 : shifted[CHI_W-1:0];

  always_ff @(posedge clk) begin
    chi2     <= chi2_next;
    over_cut <= chi2_next > chi_cut[tsel_pipe[DELAY-1]];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_zero_residuals :
  assert property (@(posedge clk) res == '0 |-> ##6 chi2 == '0 && !over_cut);
`endif

endmodule
