// Logarithmic bitmap shifter that cuts one aligned window, in two pipeline stages.
module lst_shifter
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        load_a,
    input  logic                        load_b,
    input  logic  [  CFG.bin_count-1:0] bitmap,
    input  base_t                       base,
    input  logic                        reverse,
    output logic  [CFG.window_size-1:0] window
);

  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned WIDTH = CFG.window_size;
  localparam int unsigned LEVELS = $clog2(BINS);
  localparam int unsigned FINE_LEVELS = (LEVELS + 1) / 2;
  localparam int unsigned SPAN = WIDTH + 2 ** FINE_LEVELS - 1;  // bits kept between stages
  localparam int unsigned EDGE_W = BASE_W + 2;

  typedef logic signed [EDGE_W-1:0] edge_t;

  if (BINS != 2 ** LEVELS || WIDTH > BINS) begin : g_bad_size
    $error("lst_shifter: bin count must be a power of two and hold the window");
  end

  // COARSE LEVELS
  // A reversed window is the forward window that ends at the base, read
  // backwards, so one rotator serves both directions.
  edge_t            low_bin;
  logic  [BINS-1:0] coarse;
  logic  [SPAN-1:0] span;

  assign low_bin = reverse ? edge_t'(base) - edge_t'(WIDTH - 1) : edge_t'(base);

  always_comb begin
    coarse = bitmap;
    for (int level = LEVELS - 1; level >= int'(FINE_LEVELS); level--) begin
      if (low_bin[level]) begin
        coarse = (coarse >> (2 ** level)) | (coarse << (BINS - 2 ** level));
      end
    end
    for (int j = 0; j < SPAN; j++) begin
      span[j] = coarse[j%BINS];
    end
  end

  logic  [SPAN-1:0] span_q;
  edge_t            low_bin_q;
  logic             reverse_q;

  always_ff @(posedge clk) begin
    if (load_a) begin
      span_q    <= span;
      low_bin_q <= low_bin;
      reverse_q <= reverse;
    end
  end

  // FINE LEVELS AND EDGES
  logic [ SPAN-1:0] fine;
  logic [WIDTH-1:0] in_range;
  logic [WIDTH-1:0] forward;
  logic [WIDTH-1:0] window_d;

  always_comb begin
    fine = span_q;
    for (int level = int'(FINE_LEVELS) - 1; level >= 0; level--) begin
      if (low_bin_q[level]) fine = fine >> (2 ** level);
    end
    for (int w = 0; w < WIDTH; w++) begin
      in_range[w] = (low_bin_q >= -edge_t'(w)) && (low_bin_q < edge_t'(BINS) - edge_t'(w));
    end
    forward = fine[WIDTH-1:0] & in_range;
    for (int w = 0; w < WIDTH; w++) begin
      window_d[w] = reverse_q ? forward[WIDTH-1-w] : forward[w];
    end
  end

  always_ff @(posedge clk) begin
    if (load_b) window <= window_d;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [WIDTH-1:0] model_window(input logic [BINS-1:0] map, input base_t start,
                                                    input logic backward);
    for (int w = 0; w < WIDTH; w++) begin
      int bin;
      bin = backward ? int'(start) - w : int'(start) + w;
      model_window[w] = (bin >= 0 && bin < int'(BINS)) ? map[bin] : 1'b0;
    end
  endfunction

  logic [WIDTH-1:0] check_a;
  logic [WIDTH-1:0] check_b;
  logic             check_a_valid;
  logic             check_b_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_a_valid <= 1'b0;
      check_b_valid <= 1'b0;
    end else begin
      if (load_a) check_a_valid <= 1'b1;
      if (load_b) check_b_valid <= check_a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_a) check_a <= model_window(bitmap, base, reverse);
    if (load_b) check_b <= check_a;
  end

  // verilog_format: off
  a_window_model : assert property (@(posedge clk) disable iff (!rst_n)
    check_b_valid |-> window == check_b);
  // verilog_format: on
`endif

endmodule
