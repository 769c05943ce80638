// One bin reader of the hit store: request queue, chains per bank and response merge.
module lst_store_reader
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG   = CFG_DEFAULT,
    parameter  bit          PAIR  = 1'b0,                   // projection reader, two-hit responses
    parameter  type         req_t = lst_rdreq_t,
    parameter  type         rsp_t = lst_rdpair_t,
    localparam int unsigned BW    = $clog2(CFG.bin_count),
    localparam int unsigned IW    = $clog2(CFG.hit_count)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // request and response ports
    input  logic req_valid,
    output logic req_ready,
    input  req_t req,
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp,

    // head and count-1 of the bins named by the queued request, per bank,
    // returned in the cycle after the grant
    output logic [1:0]         lookup_need,   // banks of a request ready to dispatch
    input  logic               lookup_grant,  // the lookup ports it needs serve this reader
    output logic [1:0][BW-2:0] lookup_row,
    input  logic [1:0][IW-1:0] lookup_head,
    input  logic [1:0][IW-1:0] lookup_remain,

    // bank ports
    output logic     [1:0]         bank_req,   // a chain in progress and room for its next hit
    input  logic     [1:0]         grant,
    output logic     [1:0][IW-1:0] read_addr,
    output logic     [1:0]         read_last,  // the granted read ends its chain
    input  logic     [1:0]         fresh,      // this reader's word is on the RAM output
    input  lst_hit_t [1:0]         read_hit,
    input  hit_id_t  [1:0]         read_next,
    input  logic     [1:0]         read_end    // that word ends its chain
);

  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned SEG_DEPTH = 5;  // covers the four cycles from dispatch to response
  localparam int unsigned CHAIN_DEPTH = 3;  // covers the lookup cycle
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned REQ_CW = $clog2(REQ_DEPTH + 1);
  localparam int unsigned SEG_CW = $clog2(SEG_DEPTH + 1);
  localparam int unsigned CHAIN_CW = $clog2(CHAIN_DEPTH + 1);
  localparam int unsigned DATA_CW = $clog2(DATA_DEPTH + 1);

  typedef logic [IW-1:0] index_t;
  typedef logic [BW-1:0] bin_index_t;

  // one bin of one request, as seen by its bank
  typedef struct packed {
    index_t head;
    index_t remain;  // hits after the head
  } chain_t;

  // bin order of one request, as seen by the response merge
  typedef struct packed {
    logic first_bank;
    logic two_bins;
  } segment_t;

  typedef struct packed {
    lst_hit_t hit;
    logic     chain_last;
  } data_t;

  req_t                    req_out;
  logic                    req_room;
  logic                    req_pending;
  logic                    head_valid;  // a request waits in the queue or at the port
  req_t                    head_req;
  logic                    req_pop;
  // fill levels of the request and segment queues are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [REQ_CW-1:0] req_count;
  logic       [SEG_CW-1:0] seg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  bin_index_t              bin_k;
  bin_index_t              bin_km1;
  logic       [       1:0] need;  // per bank
  logic                    ready;  // the queued request can dispatch once it has the lookup
  logic                    dispatch;

  segment_t                seg_in;
  segment_t                seg_out;
  logic                    seg_ready;
  logic                    seg_valid;
  logic                    seg_push;
  logic                    seg_pop;

  logic       [       1:0] chain_ready;
  logic       [       1:0] lookup_wait_q;  // a granted lookup returns its chain
  logic       [       1:0] chain_valid;
  chain_t     [       1:0] chain_out;
  index_t     [       1:0] cur_remain;
  logic       [       1:0] data_valid;
  data_t      [       1:0] data_out;

  logic       [       1:0] data_take;  // per bank
  logic                    out_take;

  // REQUEST QUEUE
  // A request accepted in a flush cycle is dropped with the rest. With the
  // queue empty the port's request dispatches in its own cycle, so the table
  // lookup cycle does not add to the request to response latency.
  lst_fifo #(
      .T    (req_t),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (req_valid && !(dispatch && !req_pending)),
      .in_ready (req_room),
      .in_data  (req),
      .out_valid(req_pending),
      .out_ready(req_pop),
      .out_data (req_out),
      .count    (req_count)
  );

  // Nothing is taken while in reset
  assign req_ready  = req_room && rst_n;

  // DISPATCH
  // Bins K and K-1 always fall in different banks. A chain queue keeps room
  // for the lookup still in flight.
  assign head_valid = req_pending || req_valid;
  assign head_req   = req_pending ? req_out : req;
  assign bin_k      = bin_index_t'(head_req.bin);
  assign bin_km1    = bin_k - 1'b1;

  for (genvar p = 0; p < 2; p++) begin : g_need
    assign need[p] = (head_req.rd_k && (bin_k[0] == 1'(p)))
                  || (head_req.rd_km1 && (bin_km1[0] == 1'(p)));
    assign lookup_row[p] = (bin_k[0] == 1'(p)) ? bin_k[BW-1:1] : bin_km1[BW-1:1];
  end

  assign ready = head_valid && seg_ready
              && (!need[0] || chain_ready[0])
              && (!need[1] || chain_ready[1]);
  assign lookup_need = ready ? need : '0;
  assign dispatch = ready && lookup_grant;
  assign req_pop = dispatch && req_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_wait_q <= '0;
    end else if (flush) begin
      lookup_wait_q <= '0;
    end else begin
      lookup_wait_q <= dispatch ? need : '0;
    end
  end

  assign seg_in.first_bank = head_req.rd_km1 ? bin_km1[0] : bin_k[0];
  assign seg_in.two_bins = head_req.rd_k && head_req.rd_km1;
  assign seg_push = dispatch && (need != '0);

  lst_fifo #(
      .T    (segment_t),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (seg_push),
      .in_ready (seg_ready),
      .in_data  (seg_in),
      .out_valid(seg_valid),
      .out_ready(seg_pop),
      .out_data (seg_out),
      .count    (seg_count)
  );

  // CHAINS PER BANK
  for (genvar p = 0; p < 2; p++) begin : g_chain
    chain_t                chain_in;
    logic                  chain_room;
    logic                  chain_pop;
    logic                  started_q;
    index_t                pointer_q;
    index_t                remain_q;
    logic   [CHAIN_CW-1:0] chain_count;
    logic                  data_room;
    logic   [ DATA_CW-1:0] data_count;
    logic   [   DATA_CW:0] data_used;
    data_t                 data_in;

    assign chain_in.head   = lookup_head[p];
    assign chain_in.remain = lookup_remain[p];

    lst_fifo #(
        .T    (chain_t),
        .DEPTH(CHAIN_DEPTH)
    ) u_chain_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (lookup_wait_q[p]),
        .in_ready (chain_room),
        .in_data  (chain_in),
        .out_valid(chain_valid[p]),
        .out_ready(chain_pop),
        .out_data (chain_out[p]),
        .count    (chain_count)
    );

    assign chain_ready[p] = (CHAIN_CW + 1)'(chain_count) + (CHAIN_CW + 1)'(lookup_wait_q[p])
                          < (CHAIN_CW + 1)'(CHAIN_DEPTH);

    assign cur_remain[p] = started_q ? remain_q : chain_out[p].remain;
    assign read_last[p] = (cur_remain[p] == '0);

    always_comb begin
      if (!started_q) begin
        read_addr[p] = chain_out[p].head;
      end else if (fresh[p]) begin
        read_addr[p] = index_t'(read_next[p]);
      end else begin
        read_addr[p] = pointer_q;
      end
    end

    // Credit counts the word on the RAM output, so the request never
    // depends on the consumer's ready in the same cycle.
    assign data_used   = (DATA_CW + 1)'(data_count) + (DATA_CW + 1)'(fresh[p]);
    assign bank_req[p] = chain_valid[p] && (data_used < (DATA_CW + 1)'(DATA_DEPTH));
    assign chain_pop   = grant[p] && read_last[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q <= 1'b0;
        pointer_q <= '0;
        remain_q  <= '0;
      end else if (flush) begin
        started_q <= 1'b0;
      end else begin
        if (fresh[p]) begin
          pointer_q <= index_t'(read_next[p]);
        end
        if (grant[p]) begin
          started_q <= !read_last[p];
          remain_q  <= cur_remain[p] - 1'b1;
        end
      end
    end

    assign data_in.hit        = read_hit[p];
    assign data_in.chain_last = read_end[p];

    lst_fifo #(
        .T    (data_t),
        .DEPTH(DATA_DEPTH)
    ) u_data_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (fresh[p]),
        .in_ready (data_room),
        .in_data  (data_in),
        .out_valid(data_valid[p]),
        .out_ready(data_take[p]),
        .out_data (data_out[p]),
        .count    (data_count)
    );
  end

  // RESPONSE MERGE
  if (PAIR) begin : g_pair
    // A projection response takes the next hit of every bank that the head
    // request still reads. An offer that waits for ready is held as it is,
    // and a hit of the other bank that arrives meanwhile goes in the next one.
    // A bank outside the offer shows zero, so the waiting response is stable.
    logic [1:0] bank_done_q;  // banks whose chain of the head request has ended
    logic       hold_q;  // the last offer waits for ready
    logic [1:0] offer_q;
    logic [1:0] offer;  // banks whose next hit is in the response
    logic [1:0] seg_banks;
    logic [1:0] chain_ends;

    assign seg_banks[0] = seg_out.two_bins || !seg_out.first_bank;
    assign seg_banks[1] = seg_out.two_bins || seg_out.first_bank;
    assign offer = hold_q ? offer_q : ({2{seg_valid}} & seg_banks & ~bank_done_q & data_valid);

    for (genvar p = 0; p < 2; p++) begin : g_end
      assign chain_ends[p] = offer[p] && data_out[p].chain_last;
    end

    assign rsp_valid  = offer != '0;
    assign rsp.valid  = offer;
    assign rsp.hit[0] = offer[0] ? data_out[0].hit : '0;
    assign rsp.hit[1] = offer[1] ? data_out[1].hit : '0;
    assign rsp.last   = ((bank_done_q | chain_ends) & seg_banks) == seg_banks;

    assign out_take   = rsp_valid && rsp_ready;
    assign data_take  = out_take ? offer : '0;
    assign seg_pop    = out_take && rsp.last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_done_q <= '0;
        hold_q      <= 1'b0;
        offer_q     <= '0;
      end else if (flush) begin
        bank_done_q <= '0;
        hold_q      <= 1'b0;
        offer_q     <= '0;
      end else begin
        hold_q  <= rsp_valid && !rsp_ready;
        offer_q <= offer;
        if (out_take) begin
          bank_done_q <= rsp.last ? '0 : (bank_done_q | chain_ends);
        end
      end
    end

`ifndef SYNTHESIS
    // verilog_format: off
    a_hold_offer : assert property (@(posedge clk) disable iff (!rst_n)
      hold_q |-> seg_valid && (offer_q != '0)
        && ((offer_q & ~(seg_banks & ~bank_done_q & data_valid)) == '0));
    a_open_bank : assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> (seg_banks & ~bank_done_q) != '0);
    // verilog_format: on

    for (genvar p = 0; p < 2; p++) begin : g_check_parity
      a_hit_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid && rsp.valid[p] |-> rsp.hit[p].bin[0] == 1'(p));
    end
`endif
  end else begin : g_lane
    // Bin K-1 drains before bin K. A request's first hit leaves four cycles
    // after the request is accepted.
    logic  phase_q;  // 1 while the second bin of a request drains
    logic  out_bank;
    data_t out_data;

    assign out_bank   = seg_out.first_bank ^ phase_q;
    assign out_data   = data_out[out_bank];

    assign rsp_valid  = seg_valid && data_valid[out_bank];
    assign rsp.valid  = 2'b01;
    assign rsp.hit[0] = out_data.hit;
    assign rsp.hit[1] = '0;
    assign rsp.last   = out_data.chain_last && (phase_q || !seg_out.two_bins);

    assign out_take   = rsp_valid && rsp_ready;
    assign data_take  = out_take ? {out_bank, !out_bank} : '0;
    assign seg_pop    = out_take && rsp.last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q <= 1'b0;
      end else if (flush) begin
        phase_q <= 1'b0;
      end else if (out_take && out_data.chain_last) begin
        phase_q <= !rsp.last;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_grant_requested : assert property (@(posedge clk) disable iff (!rst_n)
    (grant & ~bank_req) == '0);
  a_rsp_stable : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready && !flush |=> flush || (rsp_valid && $stable(rsp)));
  a_rsp_segment : assert property (@(posedge clk) disable iff (!rst_n)
    data_valid != '0 |-> seg_valid);
  a_lookup_ready : assert property (@(posedge clk) disable iff (!rst_n)
    lookup_grant |-> ready);
  a_request_named : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> need != '0);
  // Bin K-1 of bin 0 would wrap to the last bin
  a_km1_bin : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head_req.rd_km1 |-> head_req.bin != '0);
  // verilog_format: on

  // RESPONSE BINS
  // Each hit of a response must lie in the bin that the oldest dispatched
  // request names in the hit's bank
  req_t            sent[$];
  logic [1:0]      named;  // per bank
  bin_index_t [1:0] named_bin;
  logic [1:0]      hit_bank;  // bank of each response hit
  logic [1:0]      hit_ok;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sent.delete();
    end else begin
      if (seg_pop) void'(sent.pop_front());
      if (seg_push) sent.push_back(head_req);
    end
  end

  always_comb begin
    bin_index_t sent_k;
    named     = '0;
    named_bin = '0;
    sent_k    = '0;
    if (sent.size() != 0) begin
      sent_k = bin_index_t'(sent[0].bin);
      if (sent[0].rd_k) begin
        named[sent_k[0]]     = 1'b1;
        named_bin[sent_k[0]] = sent_k;
      end
      if (sent[0].rd_km1) begin
        named[!sent_k[0]]     = 1'b1;
        named_bin[!sent_k[0]] = sent_k - 1'b1;
      end
    end
  end

  if (PAIR) begin : g_pair_bank
    assign hit_bank = 2'b10;
  end else begin : g_lane_bank
    assign hit_bank = {1'b1, g_lane.out_bank};
  end

  for (genvar p = 0; p < 2; p++) begin : g_hit_ok
    assign hit_ok[p] = !rsp.valid[p] || (named[hit_bank[p]]
        && (rsp.hit[p].bin == $bits(rsp.hit[p].bin)'(named_bin[hit_bank[p]])));
  end

  a_rsp_hits :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> &hit_ok);

  for (genvar p = 0; p < 2; p++) begin : g_check_bank
    a_data_room :
    assert property (@(posedge clk) disable iff (!rst_n) fresh[p] |-> g_chain[p].data_room);
    a_chain_room :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_wait_q[p] |-> g_chain[p].chain_room);
  end
`endif

endmodule
