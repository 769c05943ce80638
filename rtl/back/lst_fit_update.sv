// Parameter update p' = sat(p + round(C r)), five stages.
module lst_fit_update
  import lst_pkg::*;
(
    input  logic                                     clk,
    input  logic     [FIT_INPUTS-1:0][    RES_W-1:0] res,
    input  logic     [           3:0][FIT_ROW_W-1:0] coef,    // one row per parameter
    // seed parameters of the item four cycles behind res
    input  lst_par_t                                 par,
    output lst_par_t                                 par_new
);

  localparam int unsigned PARAMS = 4;
  localparam int unsigned PROD_W = COEF_W + RES_W;
  localparam int unsigned PAIR_W = PROD_W + 1;
  localparam int unsigned QUAD_W = PROD_W + 2;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned DP_W = SUM_W - COEF_FRAC;
  localparam int unsigned NEW_W = DP_W + 1;
  localparam int unsigned PAIRS = FIT_INPUTS / 2;
  localparam int unsigned QUADS = FIT_INPUTS / 4;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [NEW_W-1:0] PAR_MAX = NEW_W'((1 << (PAR_W - 1)) - 1);
  localparam logic signed [NEW_W-1:0] PAR_MIN = -NEW_W'(1 << (PAR_W - 1));

  function automatic par_t sat_par(input logic signed [NEW_W-1:0] value);
    if (value > PAR_MAX) return PAR_MAX[PAR_W-1:0];
    if (value < PAR_MIN) return PAR_MIN[PAR_W-1:0];
    return value[PAR_W-1:0];
  endfunction

  logic signed [PROD_W-1:0] prod    [PARAMS] [FIT_INPUTS];
  logic signed [PAIR_W-1:0] pair_sum[PARAMS] [     PAIRS];
  logic signed [QUAD_W-1:0] quad_sum[PARAMS] [     QUADS];
  logic signed [ SUM_W-1:0] sum     [PARAMS];
  logic signed [  DP_W-1:0] delta   [PARAMS];
  par_t                     par_in  [PARAMS];
  logic signed [ NEW_W-1:0] moved   [PARAMS];

  // PRODUCTS
  always_ff @(posedge clk) begin
    for (int j = 0; j < PARAMS; j++) begin
      for (int i = 0; i < FIT_INPUTS; i++) begin
        prod[j][i] <= $signed(coef[j][COEF_W*i+:COEF_W]) * $signed(res[i]);
      end
    end
  end

  // ADDER TREE
  always_ff @(posedge clk) begin
    for (int j = 0; j < PARAMS; j++) begin
      for (int k = 0; k < PAIRS; k++) begin
        pair_sum[j][k] <= PAIR_W'(prod[j][2*k]) + PAIR_W'(prod[j][2*k+1]);
      end
      for (int k = 0; k < QUADS; k++) begin
        quad_sum[j][k] <= QUAD_W'(pair_sum[j][2*k]) + QUAD_W'(pair_sum[j][2*k+1]);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < PARAMS; j++) begin
      sum[j] = ROUND;
      for (int k = 0; k < QUADS; k++) begin
        sum[j] = sum[j] + SUM_W'(quad_sum[j][k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < PARAMS; j++) begin
      delta[j] <= sum[j][SUM_W-1:COEF_FRAC];
    end
  end

  // SATURATED UPDATE
  assign par_in[0] = par.curv;
  assign par_in[1] = par.phi0;
  assign par_in[2] = par.z0;
  assign par_in[3] = par.tanl;

  always_comb begin
    for (int j = 0; j < PARAMS; j++) begin
      moved[j] = NEW_W'(par_in[j]) + NEW_W'(delta[j]);
    end
  end

  always_ff @(posedge clk) begin
    par_new.curv <= sat_par(moved[0]);
    par_new.phi0 <= sat_par(moved[1]);
    par_new.z0   <= sat_par(moved[2]);
    par_new.tanl <= sat_par(moved[3]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_change_at_zero :
  assert property (@(posedge clk) res == '0 |-> ##5 par_new == $past(par));
`endif

endmodule
