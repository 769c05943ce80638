// Shadow copies of the ingest, engine, fit and dedup tables behind the APB registers.
module lst_csr_tables
  import lst_pkg::*;
  import lst_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decoded access
    input  logic               wr_en,
    input  region_e            region,
    input  eng_region_e        eng_region,
    input  logic               eng_sel,     // 0 A, 1 B
    input  logic        [ 5:0] index,
    input  logic        [ 2:0] layer,
    input  logic        [31:0] pwdata,
    output logic        [31:0] rd_data,

    // shadow tables
    input  logic                        fit_bank,
    output lst_ing_tab_t   [LAYERS-1:0] ing_shadow,
    output lst_eng_tab_t   [       1:0] eng_shadow,
    output lst_fit_tab_t                fit_shadow,
    output lst_dedup_tab_t              dedup_shadow
);

  logic [3:0] seed_index;
  assign seed_index = index[3:0];

  // TABLE REGISTERS
  lst_ing_tab_t   [LAYERS-1:0]                 ing_q;
  lst_align_tab_t [       1:0][           1:0] align_q;
  logic           [       1:0][           2:0] min_hits_q;
  lst_rz_tab_t    [       1:0]                 rz_q;
  coef_t          [       1:0][SEED_COEFS-1:0] seed_q;
  lst_proj_tab_t  [       1:0][           2:0] proj_q;
  lst_map_entry_t [       1:0][   ENTRIES-1:0] map_q;
  lst_pred_t      [LAYERS-1:0]                 fit_pred_q;
  logic           [LAYERS-1:0][          15:0] w_phi_q;
  logic           [LAYERS-1:0][          15:0] w_z_q;
  logic           [       4:0]                 chi_shift_q;
  logic           [ CHI_W-1:0]                 chi_cut_q;
  logic           [       2:0][     PAR_W-2:0] eta_thr_q;
  logic           [       2:0]                 dup_n_q;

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
    fit_shadow.bank      = fit_bank;

    dedup_shadow.dup_n   = dup_n_q;
  end

  // READ DATA
  logic [31:0] eng_word;
  logic [31:0] fit_word;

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
      RG_ING: begin
        unique case (index[1:0])
          2'd0: rd_data[PHI_W-1:0] = ing_q[layer].phi_low;
          2'd1: rd_data[PHI_W-1:0] = ing_q[layer].phi_high;
          default: rd_data[2:0] = ing_q[layer].shift;
        endcase
      end
      RG_FIT_LAYER, RG_FIT_GLOBAL: rd_data = fit_word;
      RG_ENG:                      rd_data = eng_word;
      default:                     rd_data = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every table field except the fit bank, which only a commit changes
  typedef struct packed {
    lst_ing_tab_t [LAYERS-1:0] ing;
    lst_eng_tab_t [1:0]        eng;
    lst_dedup_tab_t            dedup;
    lst_pred_t [LAYERS-1:0]    fit_pred;
    logic [LAYERS-1:0][15:0]   w_phi;
    logic [LAYERS-1:0][15:0]   w_z;
    logic [4:0]                chi_shift;
    logic [CHI_W-1:0]          chi_cut;
    logic [2:0][PAR_W-2:0]     eta_thr;
  } table_image_t;

  table_image_t table_image;

  assign table_image = '{
          ing_shadow,
          eng_shadow,
          dedup_shadow,
          fit_shadow.pred,
          fit_shadow.w_phi,
          fit_shadow.w_z,
          fit_shadow.chi_shift,
          fit_shadow.chi_cut,
          fit_shadow.eta_thr
      };

  a_tables_hold_without_write :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_en |=> $stable(table_image));
  a_other_regions_leave_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_en && !(region inside {RG_ING, RG_FIT_LAYER, RG_FIT_GLOBAL, RG_ENG})
    |=> $stable(
      table_image
  ));
`endif

endmodule
