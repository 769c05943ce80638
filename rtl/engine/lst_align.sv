// Seed-hit alignment of the two bitmap layers by logarithmic shifters.
module lst_align
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input lst_align_tab_t [              1:0] tab,
    input logic           [CFG.bin_count-1:0] bitmap_x,
    input logic           [CFG.bin_count-1:0] bitmap_y,

    input  logic      in_valid,
    output logic      in_ready,
    input  lst_seed_t in_seed,

    output logic                               out_valid,
    input  logic                               out_ready,
    output lst_seedctx_t                       out_ctx,
    output logic         [CFG.window_size-1:0] win_x,
    output logic         [CFG.window_size-1:0] win_y
);

  localparam int unsigned PRODUCT_W = BIN_W + RATIO_W;
  localparam int unsigned LAYER_X = 0;
  localparam int unsigned LAYER_Y = 1;

  logic                           product_valid;
  lst_seed_t                      product_seed;
  logic      [1:0][PRODUCT_W-1:0] product;

  logic                           shift_valid;
  lst_seed_t                      shift_seed;
  base_t     [1:0]                shift_base;
  base_t     [1:0]                base;

  logic                           product_load;
  logic                           shift_load;
  logic                           out_load;

  // HANDSHAKE
  assign out_load     = !out_valid || out_ready;
  assign shift_load   = !shift_valid || out_load;
  assign product_load = !product_valid || shift_load;
  assign in_ready     = product_load;

  // MULTIPLY STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else if (flush) begin
      product_valid <= 1'b0;
    end else if (product_load) begin
      product_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (product_load && in_valid) begin
      product_seed <= in_seed;
      for (int layer = 0; layer < 2; layer++) begin
        product[layer] <= PRODUCT_W'(in_seed.hit.bin) * PRODUCT_W'(tab[layer].ratio);
      end
    end
  end

  // BASE AND COARSE SHIFT STAGE
  // The base wraps at 12 bits only above bin 2047, where every window bin
  // lies past the last bin before and after the wrap, so the window is empty
  // either way.
  always_comb begin
    for (int layer = 0; layer < 2; layer++) begin
      base[layer] = base_t'(product[layer][PRODUCT_W-1:RATIO_FRAC])
                  + base_t'(tab[layer].offset)
                  + base_t'(product[layer][RATIO_FRAC-1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
    end else if (flush) begin
      shift_valid <= 1'b0;
    end else if (shift_load) begin
      shift_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_load && product_valid) begin
      shift_seed <= product_seed;
      shift_base <= base;
    end
  end

  lst_shifter #(
      .CFG(CFG)
  ) u_shifter_x (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_a (shift_load && product_valid),
      .load_b (out_load && shift_valid),
      .bitmap (bitmap_x),
      .base   (base[LAYER_X]),
      .reverse(tab[LAYER_X].reverse),
      .window (win_x)
  );

  lst_shifter #(
      .CFG(CFG)
  ) u_shifter_y (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_a (shift_load && product_valid),
      .load_b (out_load && shift_valid),
      .bitmap (bitmap_y),
      .base   (base[LAYER_Y]),
      .reverse(tab[LAYER_Y].reverse),
      .window (win_y)
  );

  // FINE SHIFT AND OUTPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (flush) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= shift_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && shift_valid) begin
      out_ctx.seed   <= shift_seed;
      out_ctx.base_x <= shift_base[LAYER_X];
      out_ctx.base_y <= shift_base[LAYER_Y];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_out_stable : assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable({out_ctx, win_x, win_y}));
  a_seed_bin : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> 32'(in_seed.hit.bin) < CFG.bin_count);
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({out_valid, in_ready}));
  // verilog_format: on
`endif

endmodule
