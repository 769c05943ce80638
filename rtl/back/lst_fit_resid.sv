// Phi and z residuals of the six layers at one parameter set, three stages.
module lst_fit_resid
  import lst_pkg::*;
(
    input  logic                                 clk,
    input  lst_pred_t [         1:0][LAYERS-1:0] pred,  // both active table copies
    input  logic                                 tsel,  // copy of the item entering
    input  lst_par_t                             par,
    // hits of the item two stages behind par
    input  phi_t      [  LAYERS-1:0]             phi,
    input  z_t        [  LAYERS-1:0]             z,
    input  logic      [  LAYERS-1:0]             mask,
    output logic      [2*LAYERS-1:0][ RES_W-1:0] res    // phi then z per layer
);

  localparam int unsigned PROD_W = COEF_W + PAR_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned PRED_W = SUM_W - COEF_FRAC;
  localparam int unsigned DIFF_W = PRED_W + 2;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [DIFF_W-1:0] RES_MAX = DIFF_W'((1 << (RES_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] RES_MIN = -DIFF_W'(1 << (RES_W - 1));

  function automatic logic [RES_W-1:0] sat_res(input logic signed [DIFF_W-1:0] value);
    if (value > RES_MAX) return RES_MAX[RES_W-1:0];
    if (value < RES_MIN) return RES_MIN[RES_W-1:0];
    return value[RES_W-1:0];
  endfunction

  logic signed [PROD_W-1:0] prod_curv[LAYERS];
  logic signed [PROD_W-1:0] prod_phi0[LAYERS];
  logic signed [PROD_W-1:0] prod_z0  [LAYERS];
  logic signed [PROD_W-1:0] prod_tanl[LAYERS];
  logic                     tsel_a;

  logic signed [ SUM_W-1:0] sum_phi  [LAYERS];
  logic signed [ SUM_W-1:0] sum_z    [LAYERS];
  logic signed [PRED_W-1:0] pred_phi [LAYERS];
  logic signed [PRED_W-1:0] pred_z   [LAYERS];

  logic signed [DIFF_W-1:0] diff_phi [LAYERS];
  logic signed [DIFF_W-1:0] diff_z   [LAYERS];

  // PRODUCTS
  always_ff @(posedge clk) begin
    tsel_a <= tsel;
    for (int l = 0; l < LAYERS; l++) begin
      prod_curv[l] <= pred[tsel][l].c_curv * par.curv;
      prod_phi0[l] <= pred[tsel][l].c_phi0 * par.phi0;
      prod_z0[l]   <= pred[tsel][l].c_z0 * par.z0;
      prod_tanl[l] <= pred[tsel][l].c_tanl * par.tanl;
    end
  end

  // PREDICTIONS
  // The offset joins the rounded sum shifted up, which gives the same floor
  // and saves an adder stage.
  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      sum_phi[l] = SUM_W'(prod_curv[l]) + SUM_W'(prod_phi0[l])
          + (SUM_W'(pred[tsel_a][l].off_phi) <<< COEF_FRAC) + ROUND;
      sum_z[l] = SUM_W'(prod_z0[l]) + SUM_W'(prod_tanl[l])
          + (SUM_W'(pred[tsel_a][l].off_z) <<< COEF_FRAC) + ROUND;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      pred_phi[l] <= sum_phi[l][SUM_W-1:COEF_FRAC];
      pred_z[l]   <= sum_z[l][SUM_W-1:COEF_FRAC];
    end
  end

  // RESIDUALS
  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      diff_phi[l] = $signed(DIFF_W'(phi[l])) - DIFF_W'(pred_phi[l]);
      diff_z[l]   = DIFF_W'(z[l]) - DIFF_W'(pred_z[l]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      res[2*l]   <= mask[l] ? sat_res(diff_phi[l]) : '0;
      res[2*l+1] <= mask[l] ? sat_res(diff_z[l]) : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar l = 0; l < LAYERS; l++) begin : g_assert
    a_no_hit_zero :
    assert property (@(posedge clk) !mask[l] |=> res[2*l] == '0 && res[2*l+1] == '0);
  end
`endif

endmodule
