// OR-AND coincidence of the aligned windows over the road map.
module lst_coinc
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input lst_map_entry_t [ENTRIES-1:0] map,

    input  logic                               in_valid,
    output logic                               in_ready,
    input  lst_seedctx_t                       in_ctx,
    input  logic         [CFG.window_size-1:0] win_x,
    input  logic         [CFG.window_size-1:0] win_y,

    output logic                              out_valid,
    input  logic                              out_ready,
    output lst_seedctx_t                      out_ctx,
    output logic         [CFG.road_count-1:0] roads
);

  localparam int unsigned WIDTH = CFG.window_size;
  localparam int unsigned ENTRY_COUNT = CFG.road_count / 2;
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned SHIFT_W = $clog2(WIDTH);  // first-position bits that move the slice
  localparam int unsigned PAD_W = 2 ** SHIFT_W + SLICE_W - 1;

  if (ENTRY_COUNT > ENTRIES || WIDTH > 2 ** POS_W) begin : g_bad_size
    $error("lst_coinc: road count or window size too large for the map");
  end

  // WINDOWS FOR BOTH CHARGES
  // Positions past the window read as zero through the padding.
  logic [PAD_W-1:0] pos_x;
  logic [PAD_W-1:0] pos_y;
  logic [PAD_W-1:0] neg_x;
  logic [PAD_W-1:0] neg_y;

  always_comb begin
    pos_x = '0;
    pos_y = '0;
    neg_x = '0;
    neg_y = '0;
    for (int p = 0; p < WIDTH; p++) begin
      pos_x[p] = win_x[p];
      pos_y[p] = win_y[p];
      neg_x[p] = win_x[WIDTH-1-p];
      neg_y[p] = win_y[WIDTH-1-p];
    end
  end

  // ROADS
  // Each road and layer reads its four positions through one 4-bit slice
  // select. It is built as a logarithmic shifter, largest step first, so
  // that each level only keeps the bits the next levels still need. A first
  // position at or past the window width reads nothing, so the bits of first
  // above the window gate the result instead of adding shifter levels.
  function automatic logic hit_any(input logic [PAD_W-1:0] window, input logic [POS_W-1:0] first,
                                   input logic [SLICE_W-1:0] mask);
    logic [PAD_W-1:0] slice;
    slice = window;
    for (int level = int'(SHIFT_W) - 1; level >= 0; level--) begin
      if (first[level]) slice = slice >> (2 ** level);
    end
    return |(slice[SLICE_W-1:0] & mask) && (int'(first) < int'(WIDTH));
  endfunction

  logic [CFG.road_count-1:0] roads_d;

  always_comb begin
    for (int e = 0; e < ENTRY_COUNT; e++) begin
      roads_d[e] = map[e].pos_en && hit_any(pos_x, map[e].first_x, map[e].mask_x) &&
          hit_any(pos_y, map[e].first_y, map[e].mask_y);
      roads_d[ENTRY_COUNT+e] = map[e].neg_en && hit_any(neg_x, map[e].first_x, map[e].mask_x) &&
          hit_any(neg_y, map[e].first_y, map[e].mask_y);
    end
  end

  // OUTPUT REGISTER
  assign in_ready = !out_valid || out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (flush) begin
      out_valid <= 1'b0;
    end else if (in_ready) begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      out_ctx <= in_ctx;
      roads   <= roads_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_out_stable : assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable({out_ctx, roads}));
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({out_valid, in_ready}));
  // verilog_format: on
`endif

endmodule
