// Buffer contents of the store against the shadow of every fill and clear.
module lst_store_shape_check
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG       = CFG_FORMAL,
    parameter  bit          SEED_LIST = 1'b1,
    localparam int unsigned BINS      = CFG.bin_count,
    localparam int unsigned HITS      = CFG.hit_count,
    localparam int unsigned BW        = $clog2(BINS),
    localparam int unsigned IW        = $clog2(HITS),
    localparam int unsigned HIT_W     = $bits(lst_hit_t)
) (
    input logic clk,
    input logic rst_n,

    // shadow of every fill and clear
    input cnt_t     [1:0]           filled,
    input lst_hit_t [1:0][HITS-1:0] hits,

    // store state, per buffer
    input logic [1:0][BINS-1:0]                 bitmap_state,
    input cnt_t [1:0]                           hits_state,
    input logic [1:0][BINS-1:0][  IW-1:0]       head_state,    // by bin
    input logic [1:0][BINS-1:0][  IW-1:0]       remain_state,  // by bin
    input logic [1:0][     1:0][HITS-1:0][63:0] word_state,    // by parity bank and id
    input logic [1:0][HITS-1:0][    63:0]       seed_state
);

  logic [1:0][CNT_W-1:0] shadow_n;
  logic [1:0][HITS-1:0][BW-1:0] shadow_bin;
  lst_hit_t [1:0][HITS-1:0] shadow_hit;

  assign shadow_n   = filled;
  assign shadow_hit = hits;

  for (genvar b = 0; b < 2; b++) begin : g_shadow
    for (genvar i = 0; i < HITS; i++) begin : g_hit
      assign shadow_bin[b][i] = hits[b][i].bin[BW-1:0];
    end
  end

  // PROPERTIES
  // ok gathers every property, for proofs that assume this check
  logic [1:0]                count_ok;
  logic [1:0][BINS-1:0][2:0] bin_ok;  // bitmap, head, count-1
  logic [1:0][HITS-1:0][1:0] word_ok;  // hit word, seed list word
  logic                      ok;

  assign ok = (&count_ok) && (&bin_ok) && (&word_ok);

  for (genvar b = 0; b < 2; b++) begin : g_buf
    assign count_ok[b] = (shadow_n[b] <= CNT_W'(HITS)) && (hits_state[b] == shadow_n[b]);

    p_count :
    assert property (@(posedge clk) !rst_n || count_ok[b]);

    // Bitmap, head and count-1 of every bin
    for (genvar k = 0; k < BINS; k++) begin : g_bin
      logic             occupied;
      logic [   IW-1:0] newest;
      logic [CNT_W-1:0] in_bin;

      always_comb begin
        occupied = 1'b0;
        newest   = '0;
        in_bin   = '0;
        for (int i = 0; i < HITS; i++) begin
          if ((CNT_W'(i) < shadow_n[b]) && (shadow_bin[b][i] == BW'(k))) begin
            occupied = 1'b1;
            newest   = IW'(i);
            in_bin   = in_bin + 1'b1;
          end
        end
      end

      assign bin_ok[b][k][0] = bitmap_state[b][k] == occupied;
      assign bin_ok[b][k][1] = !occupied || (head_state[b][k] == newest);
      assign bin_ok[b][k][2] = !occupied || (CNT_W'(remain_state[b][k]) == in_bin - 1'b1);

      p_bitmap :
      assert property (@(posedge clk) !rst_n || bin_ok[b][k][0]);
      p_head :
      assert property (@(posedge clk) !rst_n || bin_ok[b][k][1]);
      p_remain :
      assert property (@(posedge clk) !rst_n || bin_ok[b][k][2]);
    end

    // Hit word and next pointer of every stored id
    for (genvar i = 0; i < HITS; i++) begin : g_word
      logic          older;  // an older hit shares the bin
      logic [IW-1:0] older_id;
      logic [  63:0] word;

      always_comb begin
        older    = 1'b0;
        older_id = '0;
        for (int j = 0; j < i; j++) begin
          if (shadow_bin[b][j] == shadow_bin[b][i]) begin
            older    = 1'b1;
            older_id = IW'(j);
          end
        end
      end

      assign word = word_state[b][shadow_bin[b][i][0]][i];
      assign word_ok[b][i][0] = (CNT_W'(i) >= shadow_n[b])
          || ((word[HIT_W-1:0] == shadow_hit[b][i]) && (!older || (word[HIT_W+:IW] == older_id)));
      assign word_ok[b][i][1] = !SEED_LIST || (CNT_W'(i) >= shadow_n[b])
          || (seed_state[b][i][HIT_W-1:0] == shadow_hit[b][i]);

      p_word :
      assert property (@(posedge clk) !rst_n || word_ok[b][i][0]);

      if (SEED_LIST) begin : g_seed
        p_seed :
        assert property (@(posedge clk) !rst_n || word_ok[b][i][1]);
      end
    end
  end

endmodule
