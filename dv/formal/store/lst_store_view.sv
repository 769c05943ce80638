// Store contents of every read copy with the fill write stage folded in, checked against a shadow.
module lst_store_view
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG       = CFG_FORMAL,
    parameter  bit          SEED_LIST = 1'b0,
    parameter  int unsigned COPIES    = 1,
    localparam int unsigned BINS      = CFG.bin_count,
    localparam int unsigned HITS      = CFG.hit_count,
    localparam int unsigned BW        = $clog2(BINS),
    localparam int unsigned IW        = $clog2(HITS)
) (
    input logic clk,
    input logic rst_n,

    // store inputs
    input logic      fill_valid,
    input lst_fill_t fill,
    input logic      clear_valid,
    input logic      clear_buf,

    // fill write stage and flop state of the store
    input logic                           stage_valid,
    input lst_fill_t                      stage,
    input logic      [  BW-1:0]           stage_bin,
    input logic                           stage_bank,
    input logic      [2*IW-1:0]           stage_entry,   // head and count-1 to be written
    input logic      [    63:0]           stage_word,
    input logic      [     1:0][BINS-1:0] bitmap_state,
    input cnt_t      [     1:0]           hits_state
);

  // SHADOW
  cnt_t     [1:0]           filled;
  lst_hit_t [1:0][HITS-1:0] hits;

  lst_store_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_valid (fill_valid),
      .fill       (fill),
      .clear_valid(clear_valid),
      .clear_buf  (clear_buf),
      .filled     (filled),
      .hits       (hits)
  );

  // WRITE STAGE
  // A fill in its write stage is the newest hit of its buffer
  lst_hit_t stage_hit;
  logic     stage_ok;

  assign stage_hit = '{id: stage.id, bin: stage.bin, phi: stage.phi, z: stage.z};
  assign stage_ok = !stage_valid || ((CNT_W'(stage.id) + 1'b1 == filled[stage.buf_sel])
      && (hits[stage.buf_sel][IW'(stage.id)] == stage_hit));

  a_stage :
  assert property (@(posedge clk) !rst_n || stage_ok);

  // CONTENTS OF EVERY COPY
  // Read through the flop model of the RAMs, so small sizes only. A fill in
  // its write stage is not in the RAMs yet and is taken from the stage.
  logic [COPIES-1:0] copy_ok;

  if (HITS * 64 <= 4096) begin : g_state
    logic [1:0][HITS-1:0][63:0] seed_state;

    for (genvar b = 0; b < 2; b++) begin : g_seed
      for (genvar i = 0; i < HITS; i++) begin : g_hit
        if (SEED_LIST) begin : g_list
          assign seed_state[b][i] = lst_store.g_seed.u_seed.g_buf[b].u_ram.g_flops.mem[i];
        end else begin : g_none
          assign seed_state[b][i] = '0;
        end
      end
    end

    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      logic [1:0][     1:0][HITS-1:0][63:0] word_state;
      logic [1:0][BINS-1:0][  IW-1:0]       head_state;
      logic [1:0][BINS-1:0][  IW-1:0]       remain_state;

      for (genvar b = 0; b < 2; b++) begin : g_buf
        logic stage_here;

        assign stage_here = stage_valid && (stage.buf_sel == 1'(b));

        for (genvar k = 0; k < BINS; k++) begin : g_bin
          logic [2*IW-1:0] entry;

          assign entry = (stage_here && (stage_bin == BW'(k))) ? stage_entry
              : lst_store.g_copy[c].u_copy.g_buf[b].g_bank[k%2].u_table.g_flops.mem[k/2];
          assign head_state[b][k] = entry[2*IW-1:IW];
          assign remain_state[b][k] = entry[IW-1:0];
        end

        for (genvar p = 0; p < 2; p++) begin : g_bank
          for (genvar i = 0; i < HITS; i++) begin : g_hit
            assign word_state[b][p][i] =
                (stage_here && (stage_bank == 1'(p)) && (stage.id == ID_W'(i))) ? stage_word
                : lst_store.g_copy[c].u_copy.g_buf[b].g_bank[p].u_ram.g_flops.mem[i];
          end
        end
      end

      // The seed list is not copied and is checked with copy 0
      lst_store_shape_check #(
          .CFG      (CFG),
          .SEED_LIST(SEED_LIST && (c == 0))
      ) u_shape (
          .clk         (clk),
          .rst_n       (rst_n),
          .filled      (filled),
          .hits        (hits),
          .bitmap_state(bitmap_state),
          .hits_state  (hits_state),
          .head_state  (head_state),
          .remain_state(remain_state),
          .word_state  (word_state),
          .seed_state  (seed_state)
      );

      assign copy_ok[c] = u_shape.ok;
    end
  end else begin : g_no_state
    assign copy_ok = '1;
  end

  // every property, for proofs that assume this view
  logic ok;

  assign ok = u_shadow.ok && stage_ok && (&copy_ok);

endmodule

bind lst_store lst_store_view #(
    .CFG      (CFG),
    .SEED_LIST(SEED_LIST),
    .COPIES   (COPIES)
) u_view (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_valid  (fill_valid),
    .fill        (fill),
    .clear_valid (clear_valid),
    .clear_buf   (clear_buf),
    .stage_valid (stage_valid_q),
    .stage       (stage_q),
    .stage_bin   (stage_q.bin[$clog2(CFG.bin_count)-1:0]),
    .stage_bank  (stage_q.bin[0]),
    .stage_entry (g_copy[0].u_copy.g_fill.stage_new),
    .stage_word  (update_word),
    .bitmap_state(bitmap_q),
    .hits_state  (hits_q)
);
