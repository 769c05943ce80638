// Linearized fit and chi-square cut, shared by both engines.
module lst_fit
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    parameter type item_t = lst_item_t,
    parameter type coef_req_t = lst_coef_req_t
) (
    input logic clk,
    input logic rst_n,

    // tables
    input  lst_fit_tab_t tab_shadow,
    input  ver_t         tab_shadow_version,
    input  logic         tab_force,
    output ver_t         tab_version,

    // coefficient rows from the register block, inactive bank only
    input  logic                      coef_req_valid,
    input  coef_req_t                 coef_req,
    output logic                      coef_rsp_valid,
    output logic      [FIT_ROW_W-1:0] coef_rsp_data,

    // engines A and B
    input  logic  [1:0] in_valid,
    output logic  [1:0] in_ready,
    input  item_t [1:0] in,

    // never stalls
    output logic  out_valid,
    output item_t out,

    output logic chi_drop
);

  localparam int unsigned CAND_W = $bits(lst_cand_t);
  localparam int unsigned MARK_W = $bits(lst_mark_t);
  localparam int unsigned BODY_W = (CAND_W > MARK_W) ? CAND_W : MARK_W;
  localparam int unsigned PARAMS = 4;
  localparam int unsigned SET_W = $clog2(FIT_SETS);
  localparam int unsigned ETA_W = 2;
  localparam int unsigned LAST = 17;  // stage that drives the output

  // Stages of the fit pipeline. The item enters stage 0 after the arbiter.
  localparam int unsigned ST_RAM = 2;  // coefficient row address
  localparam int unsigned ST_NEW = 8;  // fitted parameters
  localparam int unsigned ST_RES2 = 11;  // residuals at the fitted parameters

  // A marker rides in the low bits of the candidate body, so the pipeline
  // carries one of the two.
  typedef struct packed {
    lst_item_e         kind;
    logic              engine;
    logic [BODY_W-1:0] body;
  } slot_t;

  function automatic slot_t to_slot(input item_t item, input logic engine);
    slot_t slot;
    slot.kind   = item.kind;
    slot.engine = engine;
    slot.body   = (item.kind == ITEM_CAND) ? BODY_W'(item.cand) : BODY_W'(item.mark);
    return slot;
  endfunction

  function automatic item_t to_item(input slot_t slot);
    item_t item;
    item.kind = slot.kind;
    item.cand = '0;
    item.mark = '0;
    if (slot.kind == ITEM_CAND) begin
      item.cand = lst_cand_t'(slot.body[CAND_W-1:0]);
    end else begin
      item.mark = lst_mark_t'(slot.body[MARK_W-1:0]);
    end
    item.cand.engine = slot.engine;
    return item;
  endfunction

  // ARBITER
  logic  [1:0] grant;
  slot_t       slot_in;
  logic        valid_in;

  // Nothing is taken while in reset
  lst_rr_arb #(
      .N(2)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (in_valid & {2{rst_n}}),
      .take (1'b1),
      .grant(grant)
  );

  assign in_ready = grant;
  assign valid_in = |grant;
  assign slot_in  = to_slot(grant[1] ? in[1] : in[0], grant[1]);

  // STAGE 0
  logic valid0;
  slot_t slot0;
  logic start0;
  ver_t version0;
  /* verilator lint_off UNUSEDSIGNAL */
  lst_mark_t mark0;  // only the version of a marker is read here
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid0 <= 1'b0;
    end else begin
      valid0 <= valid_in;
    end
  end

  always_ff @(posedge clk) begin
    slot0 <= slot_in;
  end

  assign start0   = valid0 && (slot0.kind == ITEM_START);
  assign mark0    = lst_mark_t'(slot0.body[MARK_W-1:0]);
  assign version0 = mark0.ctx.version;

  // COEFFICIENT ROW ACCESS
  // Requests are registered once before the RAM and answered three cycles
  // after they arrive, writes included (with the row written).
  logic                      coef_valid_q;
  coef_req_t                 coef_q;
  logic                      rsp_valid_q;
  logic                      rsp_write;
  logic                      rsp_bank;
  logic      [          1:0] rsp_param;
  logic      [FIT_ROW_W-1:0] rsp_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_valid_q   <= 1'b0;
      rsp_valid_q    <= 1'b0;
      coef_rsp_valid <= 1'b0;
    end else begin
      coef_valid_q   <= coef_req_valid;
      rsp_valid_q    <= coef_valid_q;
      coef_rsp_valid <= rsp_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    coef_q    <= coef_req;
    rsp_write <= coef_q.write;
    rsp_bank  <= coef_q.bank;
    rsp_param <= coef_q.param;
    rsp_data  <= coef_q.data;
  end

  if (CFG.fit_en) begin : g_fit
    // ACTIVE TABLES
    // Two copies, so that items of the last event still in flight keep
    // their table when the next event's START switches to the other copy.
    lst_fit_tab_t [1:0] tab;
    ver_t         [1:0] copy_version;
    logic         [1:0] boundary;
    logic               sel;
    logic               switch_tab;

    assign switch_tab = start0 && (version0 != copy_version[sel]);

    for (genvar c = 0; c < 2; c++) begin : g_copy
      assign boundary[c] = switch_tab && (sel != 1'(c));

      lst_tab_reg #(
          .T(lst_fit_tab_t)
      ) u_tab (
          .clk           (clk),
          .rst_n         (rst_n),
          .shadow        (tab_shadow),
          .shadow_version(tab_shadow_version),
          .boundary      (boundary[c]),
          .event_version (version0),
          .force_load    (tab_force),
          .active        (tab[c]),
          .version       (copy_version[c])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sel <= 1'b0;
      end else if (tab_force) begin
        sel <= 1'b0;
      end else if (switch_tab) begin
        sel <= !sel;
      end
    end

    assign tab_version = copy_version[sel];

    // PIPELINE REGISTERS
    logic      [   LAST:1] valid;
    logic      [   LAST:1] tsel;
    // Packed, so that synthesis keeps it as flops and not as one wide memory
    slot_t     [   LAST:1] slot;
    lst_cand_t             cand        [0:LAST];
    logic      [SET_W-1:0] set1;
    logic      [SET_W-1:0] set2;
    logic      [      2:1] bank;
    logic                  bank3;
    lst_par_t              par_new;
    lst_cand_t             cand_fitted;

    always_comb begin
      cand[0] = lst_cand_t'(slot0.body[CAND_W-1:0]);
      for (int s = 1; s <= LAST; s++) begin
        cand[s] = lst_cand_t'(slot[s].body[CAND_W-1:0]);
      end
    end

    always_comb begin
      cand_fitted     = cand[ST_NEW];
      cand_fitted.par = par_new;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid <= '0;
      end else begin
        valid <= {valid[LAST-1:1], valid0};
      end
    end

    always_ff @(posedge clk) begin
      slot[1] <= slot0;
      tsel[1] <= sel;
      for (int s = 2; s <= LAST; s++) begin
        slot[s] <= slot[s-1];
        tsel[s] <= tsel[s-1];
      end
      // fitted parameters replace the seed parameters
      if (slot[ST_NEW].kind == ITEM_CAND) slot[ST_NEW+1].body <= BODY_W'(cand_fitted);
    end

    // COEFFICIENT SET
    logic [PAR_W-1:0] tanl_abs;
    logic [ETA_W-1:0] eta;
    logic [      2:0] proj_mask;

    assign tanl_abs  = cand[0].par.tanl[PAR_W-1] ? PAR_W'(-cand[0].par.tanl) : cand[0].par.tanl;
    assign proj_mask = slot0.engine ? cand[0].mask[2:0] : cand[0].mask[5:3];

    always_comb begin
      eta = '0;
      for (int k = 0; k < 3; k++) begin
        eta = eta + ETA_W'(tanl_abs >= PAR_W'(tab[sel].eta_thr[k]));
      end
    end

    always_ff @(posedge clk) begin
      set1    <= {slot0.engine, eta, proj_mask};
      bank[1] <= tab[sel].bank;
      set2    <= set1;
      bank[2] <= bank[1];
      bank3   <= bank[2];
    end

    // COEFFICIENT RAMS
    // Bank b belongs to the register block in a cycle in which its request
    // names b, and to the fitter otherwise.
    logic [1:0][PARAMS-1:0][FIT_ROW_W-1:0] row_rdata;
    logic [1:0]                            fit_read;
    logic [1:0]                            coef_own;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign fit_read[b] = valid[ST_RAM] && (slot[ST_RAM].kind == ITEM_CAND)
          && (bank[ST_RAM] == 1'(b));
      assign coef_own[b] = coef_valid_q && (coef_q.bank == 1'(b));

      for (genvar j = 0; j < PARAMS; j++) begin : g_param
        logic             en;
        logic             we;
        logic [SET_W-1:0] addr;

        assign en   = coef_own[b] ? (!coef_q.write || (coef_q.param == 2'(j))) : fit_read[b];
        assign we   = coef_own[b] && coef_q.write;
        assign addr = coef_own[b] ? coef_q.set : set2;

        lst_ram_sp #(
            .WIDTH(FIT_ROW_W),
            .DEPTH(FIT_SETS)
        ) u_ram (
            .clk  (clk),
            .en   (en),
            .we   (we),
            .addr (addr),
            .wdata(coef_q.data),
            .rdata(row_rdata[b][j])
        );
      end
    end

    always_ff @(posedge clk) begin
      coef_rsp_data <= rsp_write ? rsp_data : row_rdata[rsp_bank][rsp_param];
    end

    // RESIDUALS AT THE SEED PARAMETERS
    lst_pred_t [1:0][LAYERS-1:0] pred;
    logic [FIT_INPUTS-1:0][RES_W-1:0] res;
    logic [FIT_INPUTS-1:0][RES_W-1:0] res_fit;

    assign pred[0] = tab[0].pred;
    assign pred[1] = tab[1].pred;

    lst_fit_resid u_resid_seed (
        .clk (clk),
        .pred(pred),
        .tsel(sel),
        .par (cand[0].par),
        .phi (cand[ST_RAM].phi),
        .z   (cand[ST_RAM].z),
        .mask(cand[ST_RAM].mask),
        .res (res)
    );

    // PARAMETER UPDATE
    lst_fit_update u_update (
        .clk    (clk),
        .res    (res),
        .coef   (row_rdata[bank3]),
        .par    (cand[ST_NEW-1].par),
        .par_new(par_new)
    );

    // RESIDUALS AT THE FITTED PARAMETERS
    lst_fit_resid u_resid_fit (
        .clk (clk),
        .pred(pred),
        .tsel(tsel[ST_NEW]),
        .par (par_new),
        .phi (cand[ST_NEW+2].phi),
        .z   (cand[ST_NEW+2].z),
        .mask(cand[ST_NEW+2].mask),
        .res (res_fit)
    );

    // CHI-SQUARE
    logic [      1:0][LAYERS-1:0][15:0] w_phi;
    logic [      1:0][LAYERS-1:0][15:0] w_z;
    logic [      1:0][       4:0]       chi_shift;
    logic [      1:0][ CHI_W-1:0]       chi_cut;
    logic [CHI_W-1:0]                   chi2;
    logic                               over_cut;

    for (genvar c = 0; c < 2; c++) begin : g_chi_tab
      assign w_phi[c]     = tab[c].w_phi;
      assign w_z[c]       = tab[c].w_z;
      assign chi_shift[c] = tab[c].chi_shift;
      assign chi_cut[c]   = tab[c].chi_cut;
    end

    lst_fit_chi u_chi (
        .clk      (clk),
        .res      (res_fit),
        .w_phi    (w_phi),
        .w_z      (w_z),
        .chi_shift(chi_shift),
        .chi_cut  (chi_cut),
        .tsel     (tsel[ST_RES2]),
        .chi2     (chi2),
        .over_cut (over_cut)
    );

    // OUTPUT
    logic is_cand;

    assign is_cand   = slot[LAST].kind == ITEM_CAND;
    assign out_valid = valid[LAST] && !(is_cand && over_cut);
    assign chi_drop  = valid[LAST] && is_cand && over_cut;

    always_comb begin
      out = to_item(slot[LAST]);
      if (is_cand) out.cand.chi2 = chi2;
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    for (genvar b = 0; b < 2; b++) begin : g_bank_assert
      a_bank_owner :
      assert property (@(posedge clk) disable iff (!rst_n) !(coef_own[b] && fit_read[b]));
    end
`endif
  end else begin : g_pass
    // The minimal build keeps only the table version, which the register
    // block watches to release the shadow.
    logic unused_fit;  // no fit table and no coefficient RAM in this build
    logic unused_active;

    assign unused_fit = ^{tab_shadow, rsp_bank, rsp_param, coef_q.set, unused_active};

    lst_tab_reg #(
        .T(logic)
    ) u_tab (
        .clk           (clk),
        .rst_n         (rst_n),
        .shadow        (1'b0),
        .shadow_version(tab_shadow_version),
        .boundary      (start0),
        .event_version (version0),
        .force_load    (tab_force),
        .active        (unused_active),
        .version       (tab_version)
    );

    always_ff @(posedge clk) begin
      coef_rsp_data <= rsp_write ? rsp_data : '0;
    end

    always_comb begin
      out = to_item(slot0);
      if (slot0.kind == ITEM_CAND) out.cand.chi2 = '0;
    end

    assign out_valid = valid0;
    assign chi_drop  = 1'b0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready));
  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (in_ready & ~in_valid) == '0);
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid != '0) |-> (in_ready != '0));
  a_drop_cand_only :
  assert property (@(posedge clk) disable iff (!rst_n) chi_drop |-> !out_valid);
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) coef_req_valid |-> ##3 coef_rsp_valid);
`endif

endmodule
