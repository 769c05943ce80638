// Times each event's seed loop from the hand-off between coincidence and the lanes.
module tb_loop_trace
  import lst_pkg::*;
#(
    parameter bit          ENGINE = 1'b0,
    parameter int unsigned LANES  = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ev_start,
    input lst_evctx_t       ev_ctx,
    input logic             vector_valid,
    input logic             noroad,
    input logic [LANES-1:0] lane_free,
    input logic             out_valid,
    input logic             out_ready,
    input lst_item_t        out
);

  longint unsigned cycle;
  int              open_records[$];  // indices into tb_top_pkg::loops, oldest first

  // A seed hit leaves the coincidence output when it has no road or a lane
  // input register is empty, and the loop stalls otherwise
  always @(posedge clk) begin
    if (!rst_n) begin
      open_records.delete();
    end else begin
      int newest;
      newest = open_records.size() > 0 ? open_records[$] : -1;

      if (ev_start) begin
        tb_top_pkg::loop_t record;
        record = '{default: 0};
        record.engine = ENGINE;
        record.tag = int'(ev_ctx.tag);
        tb_top_pkg::loops.push_back(record);
        open_records.push_back(tb_top_pkg::loops.size() - 1);
      end

      if (newest >= 0 && newest < tb_top_pkg::loops.size() && vector_valid) begin
        if (noroad || lane_free != '0) begin
          if (tb_top_pkg::loops[newest].takes == 0) tb_top_pkg::loops[newest].first = cycle;
          tb_top_pkg::loops[newest].last = cycle;
          tb_top_pkg::loops[newest].takes++;
        end else begin
          tb_top_pkg::loops[newest].stalls++;
        end
      end

      if (out_valid && out_ready && out.kind == ITEM_END && open_records.size() > 0) begin
        int oldest;
        oldest = open_records.pop_front();
        if (oldest < tb_top_pkg::loops.size()) begin
          tb_top_pkg::loops[oldest].design_loop = 64'(out.mark.loop_cycles[ENGINE]);
          tb_top_pkg::loops[oldest].design_seeds = 64'(out.mark.seeds[ENGINE]);
          tb_top_pkg::loops[oldest].cut = out.mark.flags.cut;
          tb_top_pkg::loops[oldest].ended = 1'b1;
        end
      end
    end
    cycle++;
  end

endmodule

bind lst_engine tb_loop_trace #(
    .ENGINE(ENGINE),
    .LANES (LANES)
) u_loop_trace (
    .clk         (clk),
    .rst_n       (rst_n),
    .ev_start    (ev_start),
    .ev_ctx      (ev_ctx),
    .vector_valid(coinc_out_valid),
    .noroad      (noroad),
    .lane_free   (lane_free),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out         (out)
);
