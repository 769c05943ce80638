module shifter_formal
  import lst_pkg::*;
#(
    parameter int CONFIG = 1,  // 0 default build, 1 formal sizes
    parameter lst_cfg_t CFG = (CONFIG == 1) ? CFG_FORMAL : CFG_DEFAULT
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      load_a,
    input logic                      load_b,
    input logic  [CFG.bin_count-1:0] bitmap,
    input base_t                     base,
    input logic                      reverse
);

  localparam int BINS = CFG.bin_count;
  localparam int WIDTH = CFG.window_size;

  logic [WIDTH-1:0] window;

  lst_shifter #(
      .CFG(CFG)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_a (load_a),
      .load_b (load_b),
      .bitmap (bitmap),
      .base   (base),
      .reverse(reverse),
      .window (window)
  );

  // REFERENCE
  function automatic logic [WIDTH-1:0] model_window(input logic [BINS-1:0] map, input base_t start,
                                                    input logic backward);
    for (int w = 0; w < WIDTH; w++) begin
      int bin;
      bin = backward ? int'(start) - w : int'(start) + w;
      model_window[w] = (bin >= 0 && bin < BINS) ? map[bin] : 1'b0;
    end
  endfunction

  logic             ref_a_valid = 1'b0;
  logic             ref_b_valid = 1'b0;
  logic [WIDTH-1:0] ref_a;
  logic [WIDTH-1:0] ref_b;

  always_ff @(posedge clk) begin
    if (load_a) begin
      ref_a       <= model_window(bitmap, base, reverse);
      ref_a_valid <= 1'b1;
    end
    if (load_b) begin
      ref_b       <= ref_a;
      ref_b_valid <= ref_a_valid;
    end
  end

  // PROPERTY
  always_comb begin
    if (ref_b_valid) assert (window == ref_b);
  end

endmodule
