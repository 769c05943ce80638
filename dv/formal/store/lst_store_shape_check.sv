// Buffer contents of the store against a shadow of every fill and clear.
module lst_store_shape_check
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG       = CFG_FORMAL,
    parameter  bit          SEED_LIST = 1'b1,
    localparam int unsigned BINS      = CFG.bin_count,
    localparam int unsigned HITS      = CFG.hit_count,
    localparam int unsigned BW        = $clog2(BINS),
    localparam int unsigned IW        = $clog2(HITS)
) (
    input logic clk,
    input logic rst_n,

    input logic      fill_valid,
    input lst_fill_t fill,
    input logic      clear_valid,
    input logic      clear_buf,

    // store state, per buffer
    input logic [1:0][BINS-1:0]                 bitmap_state,
    input cnt_t [1:0]                           hits_state,
    input logic [1:0][BINS-1:0][  IW-1:0]       head_state,    // by bin
    input logic [1:0][BINS-1:0][  IW-1:0]       remain_state,  // by bin
    input logic [1:0][     1:0][HITS-1:0][63:0] word_state,    // by parity bank and id
    input logic [1:0][HITS-1:0][    63:0]       seed_state,

    output cnt_t [1:0] filled  // hits per buffer since its clear
);

  // SHADOW
  logic     [1:0][CNT_W-1:0]         shadow_n;
  logic     [1:0][ HITS-1:0][BW-1:0] shadow_bin;
  lst_hit_t [1:0][ HITS-1:0]         shadow_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_n <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        shadow_n[b] <= ((clear_valid && (clear_buf == 1'(b))) ? '0 : shadow_n[b])
                     + CNT_W'(fill_valid && (fill.buf_sel == 1'(b)));
      end
    end
  end

  // Entries at or above the count are never read, so they need no reset.
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (fill_valid && (fill.buf_sel == 1'(b))) begin
        shadow_bin[b][fill.id[IW-1:0]] <= fill.bin[BW-1:0];
        shadow_hit[b][fill.id[IW-1:0]] <= '{id: fill.id, bin: fill.bin, phi: fill.phi, z: fill.z};
      end
    end
  end

  assign filled = shadow_n;

  // PROPERTIES
  for (genvar b = 0; b < 2; b++) begin : g_buf
    p_count :
    assert property (@(posedge clk)
      !rst_n || ((shadow_n[b] <= CNT_W'(HITS)) && (hits_state[b] == shadow_n[b])));

    // Bitmap, head and count-1 of every bin
    for (genvar k = 0; k < BINS; k++) begin : g_bin
      logic             occupied;
      logic [   IW-1:0] newest;
      logic [CNT_W-1:0] hits;

      always_comb begin
        occupied = 1'b0;
        newest   = '0;
        hits     = '0;
        for (int i = 0; i < HITS; i++) begin
          if ((CNT_W'(i) < shadow_n[b]) && (shadow_bin[b][i] == BW'(k))) begin
            occupied = 1'b1;
            newest   = IW'(i);
            hits     = hits + 1'b1;
          end
        end
      end

      p_bitmap :
      assert property (@(posedge clk) !rst_n || (bitmap_state[b][k] == occupied));
      p_head :
      assert property (@(posedge clk) !rst_n || !occupied || (head_state[b][k] == newest));
      p_remain :
      assert property (@(posedge clk)
        !rst_n || !occupied || (CNT_W'(remain_state[b][k]) == hits - 1'b1));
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

      p_word :
      assert property (@(posedge clk) !rst_n || (CNT_W'(i) >= shadow_n[b]) || ((word[$bits(
          lst_hit_t
      )-1:0] == shadow_hit[b][i]) && (!older || (word[$bits(
          lst_hit_t
      )+:IW] == older_id))));

      if (SEED_LIST) begin : g_seed
        p_seed :
        assert property (@(posedge clk)
          !rst_n || (CNT_W'(i) >= shadow_n[b])
          || (seed_state[b][i][$bits(
            lst_hit_t
        )-1:0] == shadow_hit[b][i]));
      end
    end
  end

endmodule
