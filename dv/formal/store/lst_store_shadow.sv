// Shadow copy of the hits filled into each store buffer since its clear.
module lst_store_shadow
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG  = CFG_FORMAL,
    localparam int unsigned BINS = CFG.bin_count,
    localparam int unsigned HITS = CFG.hit_count,
    localparam int unsigned IW   = $clog2(HITS)
) (
    input logic clk,
    input logic rst_n,

    input logic      fill_valid,
    input lst_fill_t fill,
    input logic      clear_valid,
    input logic      clear_buf,

    output cnt_t     [1:0]           filled,  // hits per buffer since its clear
    output lst_hit_t [1:0][HITS-1:0] hits     // by id
);

  cnt_t     [1:0]           filled_q;
  lst_hit_t [1:0][HITS-1:0] hits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        filled_q[b] <= ((clear_valid && (clear_buf == 1'(b))) ? '0 : filled_q[b])
                     + CNT_W'(fill_valid && (fill.buf_sel == 1'(b)));
      end
    end
  end

  // Entries at or above the count are never read, so they need no reset.
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (fill_valid && (fill.buf_sel == 1'(b))) begin
        hits_q[b][fill.id[IW-1:0]] <= '{id: fill.id, bin: fill.bin, phi: fill.phi, z: fill.z};
      end
    end
  end

  assign filled = filled_q;
  assign hits   = hits_q;

  // PROPERTIES
  logic [1:0]           filled_ok;
  logic [1:0][HITS-1:0] hit_ok;
  logic                 ok;  // every property, for proofs that assume this module

  assign ok = (&filled_ok) && (&hit_ok);

  for (genvar b = 0; b < 2; b++) begin : g_buf
    assign filled_ok[b] = filled_q[b] <= CNT_W'(HITS);

    p_filled :
    assert property (@(posedge clk) !rst_n || filled_ok[b]);

    for (genvar i = 0; i < HITS; i++) begin : g_hit
      assign hit_ok[b][i] = (CNT_W'(i) >= filled_q[b])
          || ((32'(hits_q[b][i].id) == i) && (32'(hits_q[b][i].bin) < BINS));

      p_hit :
      assert property (@(posedge clk) !rst_n || hit_ok[b][i]);
    end
  end

endmodule
