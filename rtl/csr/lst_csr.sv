// APB4 registers, shadow tables, commit control and counters.
module lst_csr
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    parameter type coef_req_t = lst_coef_req_t
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [APB_AW-1:0] paddr,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic              pready,
    output logic [      31:0] prdata,
    output logic              pslverr,

    // shadow tables
    output lst_ing_tab_t   [LAYERS-1:0] ing_shadow,
    output lst_eng_tab_t   [       1:0] eng_shadow,
    output lst_fit_tab_t                fit_shadow,
    output lst_dedup_tab_t              dedup_shadow,
    output ver_t                        tab_version,
    output logic                        tab_force,

    // stage versions: ingest 0..5, engines 6..7, fit 8, dedup 9
    input ver_t [9:0] stage_version,

    // commit binding from the event sequencer
    output logic commit_pending,
    input  logic commit_bind,
    input  logic idle,

    // fit coefficient rows
    output logic                      coef_req_valid,
    output coef_req_t                 coef_req,
    input  logic                      coef_rsp_valid,
    input  logic      [FIT_ROW_W-1:0] coef_rsp_data,

    // counters
    input logic                     stat_valid,
    input lst_evstat_t              stat,
    input logic        [LAYERS-1:0] window_drop,
    input logic        [LAYERS-1:0] frame_drop,
    input logic                     chi_drop,
    input logic        [       1:0] minhit_drop
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned EV_REGS = 18;  // 0x100 to 0x144
  localparam int unsigned TOT_REGS = 13;  // 0x180 to 0x1B0
  localparam int unsigned SEED_COEFS = 12;  // 4 parameters x 3 inputs
  localparam int unsigned FIT_GLOBALS = 6;  // 0x3C0 to 0x3D4
  localparam int unsigned RSP_WAIT = 4;  // cycles a row read waits for data

  // Snapshot register indices
  localparam int unsigned EV_SEEDS = 6;
  localparam int unsigned EV_HALTS = 8;
  localparam int unsigned EV_NOROAD = 10;
  localparam int unsigned EV_CANDS = 12;
  localparam int unsigned EV_TRACKS = 13;
  localparam int unsigned EV_INFO = 14;
  localparam int unsigned EV_PREFIX = 15;
  localparam int unsigned EV_LOOP = 16;

  // Total register indices
  localparam int unsigned TOT_EVENTS = 0;
  localparam int unsigned TOT_MALFORMED = 1;
  localparam int unsigned TOT_CUT = 2;
  localparam int unsigned TOT_TRUNC = 3;
  localparam int unsigned TOT_DROPPED = 4;
  localparam int unsigned TOT_WINDOW = 5;
  localparam int unsigned TOT_FRAME = 6;
  localparam int unsigned TOT_CHI = 7;
  localparam int unsigned TOT_MINHIT = 8;
  localparam int unsigned TOT_SEEDS = 9;
  localparam int unsigned TOT_LOOP = 11;

  typedef enum logic [3:0] {
    RG_NONE,
    RG_ID,
    RG_IP_VERSION,
    RG_CTRL,
    RG_STATUS,
    RG_COMMIT,
    RG_SCRATCH,
    RG_FIT_CMD,
    RG_CONFIG,
    RG_EV,
    RG_TOT,
    RG_ING,
    RG_FIT_LAYER,
    RG_FIT_GLOBAL,
    RG_FIT_STAGE,
    RG_ENG
  } region_e;

  typedef enum logic [2:0] {
    ENG_ALIGN,
    ENG_MIN_HITS,
    ENG_RZ,
    ENG_SEED,
    ENG_PROJ,
    ENG_MAP
  } eng_region_e;

  // DECODE
  region_e           region;
  eng_region_e       eng_region;
  logic              eng_sel;  // 0 A, 1 B
  logic        [5:0] index;  // register within its region
  logic        [2:0] layer;
  logic              mapped;
  logic              read_only;
  logic              is_table;

  always_comb begin
    region     = RG_NONE;
    eng_region = ENG_ALIGN;
    eng_sel    = 1'b0;
    index      = '0;
    layer      = '0;

    if (paddr[1:0] == 2'b00) begin
      if (paddr < 16'h0020) begin
        unique case (paddr[4:2])
          3'd0: region = RG_ID;
          3'd1: region = RG_IP_VERSION;
          3'd2: region = RG_CTRL;
          3'd3: region = RG_STATUS;
          3'd4: region = RG_COMMIT;
          3'd5: region = RG_SCRATCH;
          3'd6: region = RG_FIT_CMD;
          default: region = RG_CONFIG;
        endcase
      end else if (paddr >= REG_EV_BASE && paddr < REG_EV_BASE + APB_AW'(4 * EV_REGS)) begin
        region = RG_EV;
        index  = paddr[7:2];
      end else if (paddr >= REG_TOT_BASE && paddr < REG_TOT_BASE + APB_AW'(4 * TOT_REGS)) begin
        region = RG_TOT;
        index  = 6'(paddr[6:2]);
      end else if (paddr >= REG_ING_BASE && paddr < REG_ING_BASE + APB_AW'(16 * LAYERS)
                   && paddr[3:2] != 2'd3) begin
        region = RG_ING;
        layer  = paddr[6:4];
        index  = 6'(paddr[3:2]);
      end else if (paddr >= REG_FIT_BASE && paddr < REG_FIT_BASE + APB_AW'(32 * LAYERS)) begin
        region = RG_FIT_LAYER;
        layer  = paddr[7:5];
        index  = 6'(paddr[4:2]);
      end else if (paddr >= REG_FIT_BASE + APB_AW'(32 * LAYERS)
                   && paddr < REG_FIT_BASE + APB_AW'(32 * LAYERS + 4 * FIT_GLOBALS)) begin
        region = RG_FIT_GLOBAL;
        index  = 6'(paddr[4:2]);
      end else if (paddr >= REG_FIT_STAGE && paddr < REG_FIT_STAGE + APB_AW'(4 * FIT_INPUTS)) begin
        region = RG_FIT_STAGE;
        index  = 6'(paddr[5:2]);
      end else if (paddr[15:12] == 4'h1 || paddr[15:12] == 4'h2) begin
        eng_sel = paddr[13];
        if (paddr[11:0] < 12'h008) begin
          region     = RG_ENG;
          eng_region = ENG_ALIGN;
          index      = 6'(paddr[2]);
        end else if (paddr[11:0] == 12'h008) begin
          region     = RG_ENG;
          eng_region = ENG_MIN_HITS;
        end else if (paddr[11:0] >= 12'h010 && paddr[11:0] < 12'h01C) begin
          region     = RG_ENG;
          eng_region = ENG_RZ;
          index      = 6'(paddr[3:2]);
        end else if (paddr[11:0] >= 12'h040 && paddr[11:0] < 12'h040 + 12'(4 * SEED_COEFS)) begin
          region     = RG_ENG;
          eng_region = ENG_SEED;
          index      = 6'(paddr[5:2]);
        end else if (paddr[11:0] >= 12'h100 && paddr[11:0] < 12'h160) begin
          region     = RG_ENG;
          eng_region = ENG_PROJ;
          layer      = 3'(paddr[6:5]);
          index      = 6'(paddr[4:2]);
        end else if (paddr[11:0] >= REG_ENG_MAP[11:0]
                     && paddr[11:0] < REG_ENG_MAP[11:0] + 12'(4 * ENTRIES)) begin
          region     = RG_ENG;
          eng_region = ENG_MAP;
          index      = paddr[7:2];
        end
      end
    end
  end

  assign mapped    = (region != RG_NONE);
  assign read_only = (region inside {RG_ID, RG_IP_VERSION, RG_STATUS, RG_CONFIG, RG_EV, RG_TOT});
  assign is_table  = (region inside {RG_ING, RG_FIT_LAYER, RG_FIT_GLOBAL, RG_FIT_STAGE, RG_ENG});

  logic [3:0] seed_index;
  assign seed_index = index[3:0];

  // ACCESS CONTROL
  logic access;
  logic wr_err;
  logic wr_en;
  logic protect;
  logic cmd_busy;
  logic stage_lag;

  always_comb begin
    stage_lag = 1'b0;
    for (int s = 0; s < STAGES; s++) begin
      if (stage_version[s] != tab_version) stage_lag = 1'b1;
    end
  end

  // Every stage takes the shadow in a forced load cycle, so a write there is safe
  assign protect = commit_pending || (stage_lag && !tab_force);
  assign pready  = rst_n;
  assign access  = psel && penable && pready;

  // FIT_STAGE takes no write while a row read may still land in it
  always_comb begin
    wr_err = !mapped || read_only || (pstrb != 4'hF);
    if (is_table && protect) wr_err = 1'b1;
    if (region == RG_COMMIT && protect) wr_err = 1'b1;
    if (region == RG_FIT_CMD && (protect || cmd_busy || (pwdata[16] && pwdata[17]))) begin
      wr_err = 1'b1;
    end
    if (region == RG_FIT_STAGE && cmd_busy) wr_err = 1'b1;
  end

  assign wr_en   = access && pwrite && !wr_err;
  assign pslverr = access && (pwrite ? wr_err : !mapped);

  // SHADOW TABLES
  logic                                            fit_bank_q;
  logic                                            swap_pending_q;
  logic                                            commit_write;
  logic                                            bind_now;
  lst_ing_tab_t   [    LAYERS-1:0]                 ing_q;
  lst_align_tab_t [           1:0][           1:0] align_q;
  logic           [           1:0][           2:0] min_hits_q;
  lst_rz_tab_t    [           1:0]                 rz_q;
  coef_t          [           1:0][SEED_COEFS-1:0] seed_q;
  lst_proj_tab_t  [           1:0][           2:0] proj_q;
  lst_map_entry_t [           1:0][   ENTRIES-1:0] map_q;
  lst_pred_t      [    LAYERS-1:0]                 fit_pred_q;
  logic           [    LAYERS-1:0][          15:0] w_phi_q;
  logic           [    LAYERS-1:0][          15:0] w_z_q;
  logic           [           4:0]                 chi_shift_q;
  logic           [     CHI_W-1:0]                 chi_cut_q;
  logic           [           2:0][     PAR_W-2:0] eta_thr_q;
  logic           [           2:0]                 dup_n_q;
  coef_t          [FIT_INPUTS-1:0]                 fit_stage_q;

  function automatic lst_pred_t pred_write(input lst_pred_t pred, input logic [2:0] field,
                                           input logic [19:0] data);
    lst_pred_t result;
    result = pred;
    unique case (field)
      3'd0: result.c_curv = data[COEF_W-1:0];
      3'd1: result.c_phi0 = data[COEF_W-1:0];
      3'd2: result.off_phi = data[19:0];
      3'd3: result.c_z0 = data[COEF_W-1:0];
      3'd4: result.c_tanl = data[COEF_W-1:0];
      3'd5: result.off_z = data[15:0];
      default: ;
    endcase
    return result;
  endfunction

  function automatic logic [31:0] pred_read(input lst_pred_t pred, input logic [2:0] field);
    logic [31:0] result;
    result = '0;
    unique case (field)
      3'd0: result[COEF_W-1:0] = pred.c_curv;
      3'd1: result[COEF_W-1:0] = pred.c_phi0;
      3'd2: result[19:0] = pred.off_phi;
      3'd3: result[COEF_W-1:0] = pred.c_z0;
      3'd4: result[COEF_W-1:0] = pred.c_tanl;
      3'd5: result[15:0] = pred.off_z;
      default: ;
    endcase
    return result;
  endfunction

  function automatic lst_align_tab_t align_entry(
      input logic [RATIO_W-1:0] ratio, input logic [OFFSET_W-1:0] offset, input logic reverse);
    lst_align_tab_t result;
    result.ratio   = ratio;
    result.offset  = offset;
    result.reverse = reverse;
    return result;
  endfunction

  logic [ RATIO_W-1:0] ratio_word;
  logic [OFFSET_W-1:0] offset_word;

  assign ratio_word  = pwdata[RATIO_W-1:0];
  assign offset_word = pwdata[16+:OFFSET_W];

  // Ingest and engine tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_q      <= '0;
      align_q    <= '0;
      min_hits_q <= '0;
      rz_q       <= '0;
      seed_q     <= '0;
      proj_q     <= '0;
      map_q      <= '0;
    end else if (wr_en && region == RG_ING) begin
      unique case (index[1:0])
        2'd0: ing_q[layer].phi_low <= pwdata[PHI_W-1:0];
        2'd1: ing_q[layer].phi_high <= pwdata[PHI_W-1:0];
        default: ing_q[layer].shift <= pwdata[2:0];
      endcase
    end else if (wr_en && region == RG_ENG) begin
      unique case (eng_region)
        ENG_ALIGN: begin
          align_q[eng_sel][index[0]] <= align_entry(ratio_word, offset_word, pwdata[31]);
        end
        ENG_MIN_HITS: min_hits_q[eng_sel] <= pwdata[2:0];
        ENG_RZ: begin
          unique case (index[1:0])
            2'd0: rz_q[eng_sel].drx <= pwdata[15:0];
            2'd1: rz_q[eng_sel].dry <= pwdata[15:0];
            default: rz_q[eng_sel].tol <= pwdata;
          endcase
        end
        ENG_SEED: seed_q[eng_sel][seed_index] <= pwdata[COEF_W-1:0];
        ENG_PROJ: begin
          if (index[2:0] < 3'd6) begin
            proj_q[eng_sel][layer[1:0]].pred <=
                pred_write(proj_q[eng_sel][layer[1:0]].pred, index[2:0], pwdata[19:0]);
          end else if (index[2:0] == 3'd6) begin
            proj_q[eng_sel][layer[1:0]].win_phi <= pwdata[15:0];
            proj_q[eng_sel][layer[1:0]].win_z   <= pwdata[16+:Z_W];
          end else begin
            proj_q[eng_sel][layer[1:0]].bin_range <= pwdata[2:0];
          end
        end
        default: begin
          map_q[eng_sel][index].first_x <= pwdata[POS_W-1:0];
          map_q[eng_sel][index].mask_x  <= pwdata[11:8];
          map_q[eng_sel][index].first_y <= pwdata[16+:POS_W];
          map_q[eng_sel][index].mask_y  <= pwdata[27:24];
          map_q[eng_sel][index].neg_en  <= pwdata[30];
          map_q[eng_sel][index].pos_en  <= pwdata[31];
        end
      endcase
    end
  end

  // Fit tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_pred_q  <= '0;
      w_phi_q     <= '0;
      w_z_q       <= '0;
      chi_shift_q <= '0;
      chi_cut_q   <= '0;
      eta_thr_q   <= '0;
      dup_n_q     <= '0;
    end else if (wr_en && region == RG_FIT_LAYER) begin
      if (index[2:0] < 3'd6) begin
        fit_pred_q[layer] <= pred_write(fit_pred_q[layer], index[2:0], pwdata[19:0]);
      end else if (index[2:0] == 3'd6) begin
        w_phi_q[layer] <= pwdata[15:0];
      end else begin
        w_z_q[layer] <= pwdata[15:0];
      end
    end else if (wr_en && region == RG_FIT_GLOBAL) begin
      unique case (index[2:0])
        3'd0: chi_shift_q <= pwdata[4:0];
        3'd1: chi_cut_q <= pwdata[CHI_W-1:0];
        3'd2: eta_thr_q[0] <= pwdata[PAR_W-2:0];
        3'd3: eta_thr_q[1] <= pwdata[PAR_W-2:0];
        3'd4: eta_thr_q[2] <= pwdata[PAR_W-2:0];
        default: dup_n_q <= pwdata[2:0];
      endcase
    end
  end

  // SHADOW OUTPUTS
  always_comb begin
    ing_shadow = ing_q;

    for (int e = 0; e < 2; e++) begin
      eng_shadow[e].align    = align_q[e];
      eng_shadow[e].map      = map_q[e];
      eng_shadow[e].rz       = rz_q[e];
      eng_shadow[e].proj     = proj_q[e];
      eng_shadow[e].min_hits = min_hits_q[e];
      eng_shadow[e].ing      = ing_q;
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 3; i++) begin
          eng_shadow[e].seed_coef[j][i] = seed_q[e][3*j+i];
        end
      end
    end

    fit_shadow.pred      = fit_pred_q;
    fit_shadow.w_phi     = w_phi_q;
    fit_shadow.w_z       = w_z_q;
    fit_shadow.chi_shift = chi_shift_q;
    fit_shadow.chi_cut   = chi_cut_q;
    fit_shadow.eta_thr   = eta_thr_q;
    fit_shadow.bank      = fit_bank_q;

    dedup_shadow.dup_n   = dup_n_q;
  end

  // COMMIT
  logic apply_now;
  logic bind_swap;

  // A commit written with nothing in flight applies at the write. Otherwise
  // it binds at the first header the sequencer accepts, or by itself once
  // nothing is in flight. Both can happen in one cycle, and the event then
  // carries the same new version that the forced load gives.
  assign commit_write = wr_en && region == RG_COMMIT && pwdata[0];
  assign apply_now    = commit_write && idle;
  assign bind_now     = apply_now || (commit_pending && (commit_bind || idle));
  assign bind_swap    = apply_now ? pwdata[1] : swap_pending_q;

  // The version and the fit bank change at the bind, so STATUS shows the
  // old version while the commit is pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      swap_pending_q <= 1'b0;
      fit_bank_q     <= 1'b0;
      tab_version    <= '0;
      tab_force      <= 1'b0;
    end else begin
      tab_force <= bind_now && idle;
      if (commit_write && !idle) begin
        commit_pending <= 1'b1;
        swap_pending_q <= pwdata[1];
      end else if (bind_now) begin
        commit_pending <= 1'b0;
        swap_pending_q <= 1'b0;
        tab_version    <= tab_version + 1'b1;
        if (bind_swap) fit_bank_q <= !fit_bank_q;
      end
    end
  end

  // FIT COEFFICIENT COMMAND
  logic [5:0] cmd_set_q;
  logic [1:0] cmd_param_q;
  logic       cmd_read_q;
  logic [1:0] cmd_age_q;
  logic       cmd_write;
  logic       cmd_start;

  assign cmd_write = wr_en && region == RG_FIT_CMD;
  assign cmd_start = cmd_write && (pwdata[16] || pwdata[17]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_set_q      <= '0;
      cmd_param_q    <= '0;
      cmd_read_q     <= 1'b0;
      cmd_busy       <= 1'b0;
      cmd_age_q      <= '0;
      coef_req_valid <= 1'b0;
    end else begin
      coef_req_valid <= cmd_start;
      if (cmd_write) begin
        cmd_set_q   <= pwdata[5:0];
        cmd_param_q <= pwdata[9:8];
      end
      if (cmd_start) begin
        cmd_busy   <= 1'b1;
        cmd_read_q <= pwdata[17];
        cmd_age_q  <= '0;
      end else if (cmd_busy) begin
        cmd_age_q <= cmd_age_q + 1'b1;
        if (coef_rsp_valid || cmd_age_q == 2'(RSP_WAIT - 1)) begin
          cmd_busy <= 1'b0;
        end
      end
    end
  end

  assign coef_req.write = !cmd_read_q;
  assign coef_req.bank  = !fit_bank_q;
  assign coef_req.set   = cmd_set_q;
  assign coef_req.param = cmd_param_q;
  assign coef_req.data  = fit_stage_q;

  logic stage_load;
  assign stage_load = cmd_busy && cmd_read_q && coef_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_stage_q <= '0;
    end else if (stage_load) begin
      fit_stage_q <= coef_rsp_data;
    end else if (wr_en && region == RG_FIT_STAGE) begin
      fit_stage_q[index[3:0]] <= pwdata[COEF_W-1:0];
    end
  end

  // COUNTERS
  logic [31:0] ev_q           [ EV_REGS];
  logic [31:0] tot_q          [TOT_REGS];
  logic [ 2:0] window_count_q;
  logic [ 2:0] frame_count_q;
  logic        chi_count_q;
  logic [ 1:0] minhit_count_q;
  logic        clear;

  function automatic logic [2:0] count_ones(input logic [LAYERS-1:0] bits);
    logic [2:0] sum;
    sum = '0;
    for (int l = 0; l < LAYERS; l++) sum = sum + 3'(bits[l]);
    return sum;
  endfunction

  function automatic logic [31:0] sat_add(input logic [31:0] total, input logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, total} + {1'b0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  assign clear = wr_en && region == RG_CTRL && pwdata[0];

  // Drop strobes are counted one cycle late to keep the adders short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      frame_count_q  <= '0;
      chi_count_q    <= 1'b0;
      minhit_count_q <= '0;
    end else begin
      window_count_q <= count_ones(window_drop);
      frame_count_q  <= count_ones(frame_drop);
      chi_count_q    <= chi_drop;
      minhit_count_q <= 2'(minhit_drop[0]) + 2'(minhit_drop[1]);
    end
  end

  logic       ev_cut;
  logic       ev_trunc;
  logic [7:0] ev_flags;

  assign ev_cut = stat.mark.ctx.cut || stat.mark.flags.cut;
  assign ev_trunc = stat.mark.flags.cand_trunc || stat.mark.flags.egr_trunc
                    || (|stat.mark.ctx.layer_trunc);
  assign ev_flags = {
    2'b00,
    stat.dropped,
    |stat.mark.ctx.layer_trunc,
    stat.mark.flags.egr_trunc,
    stat.mark.flags.cand_trunc,
    ev_cut,
    stat.mark.ctx.malformed
  };

  // Event snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < EV_REGS; r++) ev_q[r] <= '0;
    end else if (clear) begin
      for (int r = 0; r < EV_REGS; r++) ev_q[r] <= '0;
    end else if (stat_valid) begin
      for (int l = 0; l < LAYERS; l++) ev_q[l] <= 32'(stat.mark.ctx.hits[l]);
      for (int e = 0; e < 2; e++) begin
        ev_q[EV_SEEDS+e]  <= 32'(stat.mark.seeds[e]);
        ev_q[EV_HALTS+e]  <= 32'(stat.mark.halts[e]);
        ev_q[EV_NOROAD+e] <= 32'(stat.mark.noroad[e]);
        ev_q[EV_LOOP+e]   <= 32'(stat.mark.loop_cycles[e]);
      end
      ev_q[EV_CANDS]  <= 32'(stat.mark.cands);
      ev_q[EV_TRACKS] <= 32'(stat.mark.tracks);
      ev_q[EV_INFO]   <= {8'd0, ev_flags, stat.mark.ctx.version, stat.mark.ctx.tag};
      ev_q[EV_PREFIX] <= {16'd0, stat.mark.prefix[1], stat.mark.prefix[0]};
    end
  end

  // Saturating totals
  logic [TOT_REGS-1:0][31:0] tot_step;

  always_comb begin
    tot_step                = '0;
    tot_step[TOT_EVENTS]    = 32'(stat_valid);
    tot_step[TOT_MALFORMED] = 32'(stat_valid && stat.mark.ctx.malformed);
    tot_step[TOT_CUT]       = 32'(stat_valid && ev_cut);
    tot_step[TOT_TRUNC]     = 32'(stat_valid && ev_trunc);
    tot_step[TOT_DROPPED]   = 32'(stat_valid && stat.dropped);
    tot_step[TOT_WINDOW]    = 32'(window_count_q);
    tot_step[TOT_FRAME]     = 32'(frame_count_q);
    tot_step[TOT_CHI]       = 32'(chi_count_q);
    tot_step[TOT_MINHIT]    = 32'(minhit_count_q);
    for (int e = 0; e < 2; e++) begin
      tot_step[TOT_SEEDS+e] = stat_valid ? 32'(stat.mark.seeds[e]) : '0;
      tot_step[TOT_LOOP+e]  = stat_valid ? 32'(stat.mark.loop_cycles[e]) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < TOT_REGS; r++) tot_q[r] <= '0;
    end else if (clear) begin
      for (int r = 0; r < TOT_REGS; r++) tot_q[r] <= '0;
    end else begin
      for (int r = 0; r < TOT_REGS; r++) tot_q[r] <= sat_add(tot_q[r], tot_step[r]);
    end
  end

  // READ DATA
  logic [31:0] prdata_q;
  logic [31:0] scratch_q;
  logic [31:0] rd_data;
  logic [31:0] status;
  logic [31:0] config_word;
  logic [31:0] fit_cmd_word;
  logic [31:0] eng_word;
  logic [31:0] fit_word;

  assign status = {16'd0, tab_version, 4'd0, fit_bank_q, cmd_busy, protect, commit_pending};
  assign config_word = {16'(CFG.bin_count), 13'd0, CFG.dedup_en, CFG.rz_en, CFG.fit_en};
  assign fit_cmd_word = {cmd_busy, 21'd0, cmd_param_q, 2'd0, cmd_set_q};

  always_comb begin
    eng_word = '0;
    unique case (eng_region)
      ENG_ALIGN: begin
        eng_word[RATIO_W-1:0]  = align_q[eng_sel][index[0]].ratio;
        eng_word[16+:OFFSET_W] = align_q[eng_sel][index[0]].offset;
        eng_word[31]           = align_q[eng_sel][index[0]].reverse;
      end
      ENG_MIN_HITS: eng_word[2:0] = min_hits_q[eng_sel];
      ENG_RZ: begin
        unique case (index[1:0])
          2'd0: eng_word[15:0] = rz_q[eng_sel].drx;
          2'd1: eng_word[15:0] = rz_q[eng_sel].dry;
          default: eng_word = rz_q[eng_sel].tol;
        endcase
      end
      ENG_SEED: eng_word[COEF_W-1:0] = seed_q[eng_sel][seed_index];
      ENG_PROJ: begin
        if (index[2:0] < 3'd6) begin
          eng_word = pred_read(proj_q[eng_sel][layer[1:0]].pred, index[2:0]);
        end else if (index[2:0] == 3'd6) begin
          eng_word[15:0]    = proj_q[eng_sel][layer[1:0]].win_phi;
          eng_word[16+:Z_W] = proj_q[eng_sel][layer[1:0]].win_z;
        end else begin
          eng_word[2:0] = proj_q[eng_sel][layer[1:0]].bin_range;
        end
      end
      default: begin
        eng_word[POS_W-1:0] = map_q[eng_sel][index].first_x;
        eng_word[11:8]      = map_q[eng_sel][index].mask_x;
        eng_word[16+:POS_W] = map_q[eng_sel][index].first_y;
        eng_word[27:24]     = map_q[eng_sel][index].mask_y;
        eng_word[30]        = map_q[eng_sel][index].neg_en;
        eng_word[31]        = map_q[eng_sel][index].pos_en;
      end
    endcase
  end

  always_comb begin
    fit_word = '0;
    if (region == RG_FIT_LAYER) begin
      if (index[2:0] < 3'd6) begin
        fit_word = pred_read(fit_pred_q[layer], index[2:0]);
      end else if (index[2:0] == 3'd6) begin
        fit_word[15:0] = w_phi_q[layer];
      end else begin
        fit_word[15:0] = w_z_q[layer];
      end
    end else begin
      unique case (index[2:0])
        3'd0: fit_word[4:0] = chi_shift_q;
        3'd1: fit_word[CHI_W-1:0] = chi_cut_q;
        3'd2: fit_word[PAR_W-2:0] = eta_thr_q[0];
        3'd3: fit_word[PAR_W-2:0] = eta_thr_q[1];
        3'd4: fit_word[PAR_W-2:0] = eta_thr_q[2];
        default: fit_word[2:0] = dup_n_q;
      endcase
    end
  end

  always_comb begin
    rd_data = '0;
    unique case (region)
      RG_ID:                       rd_data = ID_VALUE;
      RG_IP_VERSION:               rd_data = IP_VERSION_VALUE;
      RG_STATUS:                   rd_data = status;
      RG_SCRATCH:                  rd_data = scratch_q;
      RG_FIT_CMD:                  rd_data = fit_cmd_word;
      RG_CONFIG:                   rd_data = config_word;
      RG_EV:                       rd_data = ev_q[index[4:0]];
      RG_TOT:                      rd_data = tot_q[index[3:0]];
      RG_ING: begin
        unique case (index[1:0])
          2'd0: rd_data[PHI_W-1:0] = ing_q[layer].phi_low;
          2'd1: rd_data[PHI_W-1:0] = ing_q[layer].phi_high;
          default: rd_data[2:0] = ing_q[layer].shift;
        endcase
      end
      RG_FIT_LAYER, RG_FIT_GLOBAL: rd_data = fit_word;
      RG_FIT_STAGE:                rd_data[COEF_W-1:0] = fit_stage_q[index[3:0]];
      RG_ENG:                      rd_data = eng_word;
      default:                     rd_data = '0;
    endcase
  end

  // Read data is taken in every selected cycle, so the access phase returns
  // the value of the cycle before it and the read mux stays off the output.
  always_ff @(posedge clk) begin
    if (psel) prdata_q <= rd_data;
  end

  assign prdata = prdata_q;

  // SCRATCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
    end else if (wr_en && region == RG_SCRATCH) begin
      scratch_q <= pwdata;
    end
  end

  logic unused;
  assign unused = ^{pprot, stat.mark.ctx.buf_sel, stat.mark.ctx.layer_bad};

  // ASSERTIONS
`ifndef SYNTHESIS
  typedef struct packed {
    lst_ing_tab_t [LAYERS-1:0] ing;
    lst_eng_tab_t [1:0]        eng;
    lst_dedup_tab_t            dedup;
    lst_pred_t [LAYERS-1:0]    fit_pred;
  } shadow_image_t;

  shadow_image_t               shadow_image;
  logic          [APB_AW+32:0] apb_request;
  logic                        apb_setup;

  assign shadow_image = '{ing_shadow, eng_shadow, dedup_shadow, fit_shadow.pred};
  assign apb_request  = {paddr, pwrite, pwdata};
  assign apb_setup    = psel && !penable;

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> psel && penable);
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> $stable(apb_request));
  a_bind_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_bind |-> commit_pending);
  a_force_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tab_force |=> !tab_force);
  a_no_table_write_protected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && is_table |-> !protect);
  a_shadow_stable_protected :
  assert property (@(posedge clk) disable iff (!rst_n) protect |=> $stable(shadow_image));
  a_coef_inactive_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_req_valid |-> coef_req.bank != fit_shadow.bank);
  a_coef_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_req_valid && !coef_req.write |-> ##[0:RSP_WAIT-1] coef_rsp_valid);
`endif

endmodule
