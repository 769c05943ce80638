// Seed parameters of merged triplets, one independent pipeline per way.
module lst_expand_par
  import lst_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The arithmetic has the same widths in every build
    parameter lst_cfg_t    CFG  = CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned WAYS = 1
) (
    input logic           clk,
    input logic           rst_n,
    input logic           flush,
    input lst_seed_coef_t coef,

    input  logic         [WAYS-1:0] in_valid,
    output logic         [WAYS-1:0] in_ready,
    input  lst_triplet_t [WAYS-1:0] in,

    output logic      [WAYS-1:0] out_valid,
    input  logic      [WAYS-1:0] out_ready,
    output lst_trip_t [WAYS-1:0] out
);

  localparam int unsigned PARAMS = 4;
  localparam int unsigned TERMS = 3;  // seed, X and Y hit
  localparam int unsigned VALUE_W = PHI_W + 1;  // phi as a non-negative value, or z
  localparam int unsigned PROD_W = COEF_W + VALUE_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned ROUND = 1 << (COEF_FRAC - 1);
  localparam int PAR_MAX = (1 << (PAR_W - 1)) - 1;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  if (WAYS < 1) begin : g_bad_ways
    $error("lst_expand_par: needs at least one way");
  end

  function automatic par_t saturate(input sum_t sum);
    sum_t shifted;
    shifted = sum >>> COEF_FRAC;
    if (shifted > SUM_W'(PAR_MAX)) return par_t'(PAR_MAX);
    if (shifted < -SUM_W'(PAR_MAX) - 1) return par_t'(-PAR_MAX - 1);
    return par_t'(shifted);
  endfunction

  function automatic lst_trip_t with_par(input lst_triplet_t t, input lst_par_t par);
    lst_trip_t r;
    r.seed_idx = t.seed_idx;
    r.road     = t.road;
    r.last     = t.last;
    r.none     = t.none;
    r.item     = t.item;
    r.overflow = t.overflow;
    r.hit_s    = t.hit_s;
    r.hit_x    = t.hit_x;
    r.hit_y    = t.hit_y;
    r.ka       = t.ka;
    r.kb       = t.kb;
    r.kc       = t.kc;
    r.par      = par;
    return r;
  endfunction

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic         hold_valid;
    lst_triplet_t hold;
    logic         hold_load;

    logic         prod_valid;
    lst_triplet_t prod_item;
    prod_t        prod       [PARAMS] [TERMS];
    logic         prod_load;

    logic         sum_valid;
    lst_triplet_t sum_item;
    sum_t         sum        [PARAMS];
    logic         sum_load;

    logic         res_valid;
    lst_trip_t    res;
    logic         res_load;

    value_t       value      [PARAMS] [TERMS];
    lst_par_t     par;

    // PIPELINE CONTROL
    assign res_load     = !res_valid || out_ready[w];
    assign sum_load     = !sum_valid || res_load;
    assign prod_load    = !prod_valid || sum_load;
    assign hold_load    = !hold_valid || prod_load;
    assign in_ready[w]  = hold_load && rst_n;
    assign out_valid[w] = res_valid;
    assign out[w]       = res;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid <= 1'b0;
        prod_valid <= 1'b0;
        sum_valid  <= 1'b0;
        res_valid  <= 1'b0;
      end else if (flush) begin
        hold_valid <= 1'b0;
        prod_valid <= 1'b0;
        sum_valid  <= 1'b0;
        res_valid  <= 1'b0;
      end else begin
        if (hold_load) hold_valid <= in_valid[w];
        if (prod_load) prod_valid <= hold_valid;
        if (sum_load) sum_valid <= prod_valid;
        if (res_load) res_valid <= sum_valid;
      end
    end

    // INPUT REGISTER
    always_ff @(posedge clk) begin
      if (hold_load && in_valid[w]) hold <= in[w];
    end

    // PRODUCTS
    // Curvature and phi0 take the phi strips, z0 and tan-lambda the z values
    always_comb begin
      for (int j = 0; j < PARAMS; j++) begin
        value[j][0] = (j < 2) ? {1'b0, hold.hit_s.phi} : VALUE_W'(hold.hit_s.z);
        value[j][1] = (j < 2) ? {1'b0, hold.hit_x.phi} : VALUE_W'(hold.hit_x.z);
        value[j][2] = (j < 2) ? {1'b0, hold.hit_y.phi} : VALUE_W'(hold.hit_y.z);
      end
    end

    always_ff @(posedge clk) begin
      if (prod_load && hold_valid) begin
        prod_item <= hold;
        for (int j = 0; j < PARAMS; j++) begin
          for (int i = 0; i < TERMS; i++) begin
            prod[j][i] <= PROD_W'(coef[j][i]) * PROD_W'(value[j][i]);
          end
        end
      end
    end

    // SUMS
    always_ff @(posedge clk) begin
      if (sum_load && prod_valid) begin
        sum_item <= prod_item;
        for (int j = 0; j < PARAMS; j++) begin
          sum[j] <= SUM_W'(prod[j][0]) + SUM_W'(prod[j][1]) + SUM_W'(prod[j][2]) + SUM_W'(ROUND);
        end
      end
    end

    // ROUNDING AND SATURATION
    // A closing item carries no triplet, so its parameters are zero
    always_comb begin
      par = '0;
      if (!sum_item.none) begin
        par.curv = saturate(sum[0]);
        par.phi0 = saturate(sum[1]);
        par.z0   = saturate(sum[2]);
        par.tanl = saturate(sum[3]);
      end
    end

    always_ff @(posedge clk) begin
      if (res_load && sum_valid) res <= with_par(sum_item, par);
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    a_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid[w] && !out_ready[w] |=> out_valid[w] && $stable(
        out[w]
    ));

    // Each item leaves with the parameters of a plain sum over its hits,
    // taken at its entry, and a closing item with zero parameters
    localparam int unsigned CHECK_DEPTH = 8;  // past the four stages

    function automatic par_t plain_par(input coef_t [TERMS-1:0] c, input longint v0, input longint v1,
                                       input longint v2);
      longint total;
      total = longint'(c[0]) * v0 + longint'(c[1]) * v1 + longint'(c[2]) * v2
          + (longint'(1) << (COEF_FRAC - 1));
      total = total >>> COEF_FRAC;
      if (total > longint'(PAR_MAX)) return par_t'(PAR_MAX);
      if (total < -longint'(PAR_MAX) - 1) return par_t'(-PAR_MAX - 1);
      return par_t'(total);
    endfunction

    lst_par_t    expect_in;
    lst_par_t    expect_mem [CHECK_DEPTH];
    int unsigned expect_wr;
    int unsigned expect_rd;

    always_comb begin
      expect_in = '0;
      if (!in[w].none) begin
        expect_in.curv = plain_par(coef[0], longint'(in[w].hit_s.phi), longint'(in[w].hit_x.phi),
                                   longint'(in[w].hit_y.phi));
        expect_in.phi0 = plain_par(coef[1], longint'(in[w].hit_s.phi), longint'(in[w].hit_x.phi),
                                   longint'(in[w].hit_y.phi));
        expect_in.z0 = plain_par(coef[2], longint'(in[w].hit_s.z), longint'(in[w].hit_x.z),
                                 longint'(in[w].hit_y.z));
        expect_in.tanl = plain_par(coef[3], longint'(in[w].hit_s.z), longint'(in[w].hit_x.z),
                                   longint'(in[w].hit_y.z));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_wr <= 0;
        expect_rd <= 0;
      end else if (flush) begin
        expect_wr <= 0;
        expect_rd <= 0;
      end else begin
        if (in_valid[w] && in_ready[w]) begin
          expect_mem[expect_wr%CHECK_DEPTH] <= expect_in;
          expect_wr <= expect_wr + 1;
        end
        if (out_valid[w] && out_ready[w]) expect_rd <= expect_rd + 1;
      end
    end

    a_par_plain :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid[w] |-> expect_rd != expect_wr && out[w].par == expect_mem[expect_rd%CHECK_DEPTH]);
`endif
  end

endmodule
