module pse_formal
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_FORMAL
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic                              in_valid,
    input lst_seedctx_t                      in_ctx,
    input logic         [CFG.road_count-1:0] in_roads,
    input logic                              out_ready
);

  localparam int ROADS = CFG.road_count;
  localparam int DEPTH = 4;

  logic      in_ready;
  logic      out_valid;
  lst_road_t out;
  logic      halt;

  lst_pse #(
      .CFG(CFG)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_ctx   (in_ctx),
      .in_roads (in_roads),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out),
      .halt     (halt)
  );

  // ENVIRONMENT
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (in_valid) assume (in_roads != '0);
  end

  // REFERENCE QUEUE
  // Vectors taken and not yet fully reported, oldest at index 0
  logic         [ DEPTH-1:0][ROADS-1:0] queue_roads;
  lst_seedctx_t [ DEPTH-1:0]            queue_ctx;
  logic         [       2:0]            queue_count;
  logic         [ ROADS-1:0]            sent;
  logic         [ROAD_W-1:0]            prev_road;
  logic         [       7:0]            halts;
  logic         [       1:0]            gap;
  logic                                 push;
  logic                                 pop;
  logic         [ ROADS-1:0]            out_bit;

  assign push    = in_valid && in_ready && !flush;
  assign pop     = out_valid && out_ready && out.last && !flush;
  assign out_bit = ROADS'(1) << out.road;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_count <= '0;
      sent        <= '0;
      halts       <= '0;
      gap         <= '0;
    end else begin
      queue_count <= queue_count + 3'(push) - 3'(pop);
      halts       <= (pop ? 8'd0 : halts) + 8'(halt);
      gap         <= (queue_count != '0 && !out_valid) ? gap + 2'd1 : 2'd0;
      if (out_valid && out_ready) begin
        sent      <= out.last ? '0 : (sent | out_bit);
        prev_road <= out.road;
      end
      if (pop) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          queue_roads[i] <= queue_roads[i+1];
          queue_ctx[i]   <= queue_ctx[i+1];
        end
      end
      if (push) begin
        queue_roads[queue_count-3'(pop)] <= in_roads;
        queue_ctx[queue_count-3'(pop)]   <= in_ctx;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      assert (queue_count < 3'(DEPTH));
      assert (gap != 2'd3);
      if (out_valid) begin
        assert (queue_count != '0);
        assert ((queue_roads[0] & out_bit) != '0);
        assert ((sent & out_bit) == '0);
        assert (sent == '0 || out.road > prev_road);
        assert (out.last == ((sent | out_bit) == queue_roads[0]));
        assert (out.ctx == queue_ctx[0]);
      end
      if (pop) assert (32'(halts) == $countones(queue_roads[0]) - 1);
    end
  end

endmodule
