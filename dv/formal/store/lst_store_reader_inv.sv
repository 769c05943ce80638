// Inductive invariants of one store reader against the order checker's requests.
module lst_store_reader_inv
  import lst_pkg::*;
#(
    parameter  lst_cfg_t    CFG     = CFG_FORMAL,
    parameter  int unsigned DEPTH   = 8,                     // checker queue
    parameter  bit          PAIR    = 1'b0,                  // a projection reader
    localparam int unsigned HITS    = CFG.hit_count,
    localparam int unsigned BINS    = CFG.bin_count,
    localparam int unsigned BW      = $clog2(BINS),
    localparam int unsigned IW      = $clog2(HITS),
    localparam int unsigned QW      = $clog2(DEPTH + 1),
    localparam int unsigned CHAIN_W = 2 * IW,
    localparam int unsigned DATA_W  = $bits(lst_hit_t) + 1,
    // queue depths of lst_store_reader
    localparam int unsigned REQ_D   = 4,
    localparam int unsigned SEG_D   = 5,
    localparam int unsigned CHAIN_D = 3,
    localparam int unsigned DATA_D  = 4,
    localparam int unsigned SEG_AW  = $clog2(SEG_D),
    localparam int unsigned SEG_CW  = $clog2(SEG_D + 1),
    localparam int unsigned CH_AW   = $clog2(CHAIN_D),
    localparam int unsigned CH_CW   = $clog2(CHAIN_D + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic proc_buf,
    input logic flush,

    // shadow of every fill and clear
    input cnt_t     [1:0]           filled,
    input lst_hit_t [1:0][HITS-1:0] hits,

    // order checker of this reader, progress on the head request per bank
    input lst_rdreq_t [DEPTH-1:0]         requests,
    input logic       [   QW-1:0]         queue_count,
    input logic       [      1:0]         check_started,
    input logic       [      1:0][IW-1:0] check_last_id,
    input logic       [      1:0]         check_done,
    input logic                           queue_pop,

    // request and segment queues
    input lst_rdreq_t [ REQ_D-1:0]      req_mem,
    input logic       [       1:0]      req_rd_ptr,
    input logic       [       1:0]      req_wr_ptr,
    input logic       [       2:0]      req_count,
    input logic       [ SEG_D-1:0][1:0] seg_mem,     // first bank, two bins
    input logic       [SEG_AW-1:0]      seg_rd_ptr,
    input logic       [SEG_AW-1:0]      seg_wr_ptr,
    input logic       [SEG_CW-1:0]      seg_count,
    input logic                         phase,       // lane response merge
    input logic       [       1:0]      bank_done,   // pair response merge
    input logic                         hold,
    input logic       [       1:0]      offer_held,
    input logic                         dispatch,
    input logic       [       1:0]      need,

    // per bank
    input logic     [1:0][CHAIN_D-1:0][CHAIN_W-1:0] chain_mem,     // head, count-1
    input logic     [1:0][  CH_AW-1:0]              chain_rd_ptr,
    input logic     [1:0][  CH_AW-1:0]              chain_wr_ptr,
    input logic     [1:0][  CH_CW-1:0]              chain_count,
    input logic     [1:0]                           lookup_wait,   // lookup granted last cycle
    input logic     [1:0]                           lookup_buf,
    input logic     [1:0][CHAIN_W-1:0]              lookup_entry,  // table output, head and count-1
    input logic     [1:0]                           started,
    input logic     [1:0][     IW-1:0]              pointer,
    input logic     [1:0][     IW-1:0]              remain,
    input logic     [1:0][ DATA_D-1:0][ DATA_W-1:0] data_mem,      // hit, chain end
    input logic     [1:0][        1:0]              data_rd_ptr,
    input logic     [1:0][        1:0]              data_wr_ptr,
    input logic     [1:0][        2:0]              data_count,
    input logic     [1:0]                           grant,
    input logic     [1:0]                           fresh,
    input lst_hit_t [1:0]                           read_hit,
    input hit_id_t  [1:0]                           read_next,
    input logic     [1:0]                           read_end,
    input logic     [1:0]                           read_buf
);

  localparam int unsigned JW = QW;  // request index, DEPTH for none

  // queue slot k places after ptr in a queue of the given depth
  function automatic int unsigned slot(input int unsigned ptr, input int unsigned k,
                                       input int unsigned depth);
    return (ptr + k >= depth) ? ptr + k - depth : ptr + k;
  endfunction
  localparam logic [JW-1:0] NONE = JW'(DEPTH);

  typedef logic [BW-1:0] bin_index_t;
  typedef logic [JW-1:0] job_t;
  typedef lst_hit_t [HITS-1:0] layer_t;

  layer_t layer;
  cnt_t   layer_n;

  assign layer   = hits[proc_buf];
  assign layer_n = filled[proc_buf];

  // SHADOW TABLES
  // Older and newest hits are looked up once per cycle for the processing
  // buffer, which keeps the proof's circuit small.
  logic [HITS-1:0]         has_older;
  logic [HITS-1:0][IW-1:0] older_id;
  logic [HITS-1:0][IW-1:0] older_count;
  logic [BINS-1:0]         occupied;
  logic [BINS-1:0][IW-1:0] newest_id;

  always_comb begin
    for (int i = 0; i < HITS; i++) begin
      has_older[i]   = 1'b0;
      older_id[i]    = '0;
      older_count[i] = '0;
      for (int j = 0; j < i; j++) begin
        if ((CNT_W'(j) < layer_n) && (layer[j].bin == layer[i].bin)) begin
          has_older[i]   = 1'b1;
          older_id[i]    = IW'(j);
          older_count[i] = older_count[i] + 1'b1;
        end
      end
    end
    for (int k = 0; k < BINS; k++) begin
      occupied[k]  = 1'b0;
      newest_id[k] = '0;
      for (int i = 0; i < HITS; i++) begin
        if ((CNT_W'(i) < layer_n) && (bin_index_t'(layer[i].bin) == bin_index_t'(k))) begin
          occupied[k]  = 1'b1;
          newest_id[k] = IW'(i);
        end
      end
    end
  end

  function automatic logic valid_hit(input layer_t h, input cnt_t n, input lst_hit_t hit);
    return (CNT_W'(hit.id) < n) && (h[hit.id[IW-1:0]] == hit);
  endfunction

  // REQUEST QUERIES
  function automatic logic needs(input lst_rdreq_t q, input logic p);
    bin_index_t k = bin_index_t'(q.bin);
    return (q.rd_k && (k[0] == p)) || (q.rd_km1 && (k[0] != p));
  endfunction

  function automatic bin_index_t bank_bin(input lst_rdreq_t q, input logic p);
    bin_index_t k = bin_index_t'(q.bin);
    return (k[0] == p) ? k : k - 1'b1;
  endfunction

  function automatic logic [1:0] segment(input lst_rdreq_t q);
    bin_index_t k = bin_index_t'(q.bin);
    return {q.rd_km1 ? !k[0] : k[0], q.rd_k && q.rd_km1};
  endfunction

  // NEXT REQUEST PER BANK
  // next_request[p][j] is the first queued request after j that needs bank p
  job_t [1:0][DEPTH:0] next_request;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int j = 0; j <= DEPTH; j++) begin
        next_request[p][j] = NONE;
        for (int i = DEPTH - 1; i > j; i--) begin
          if ((QW'(i) < queue_count) && needs(requests[i], 1'(p))) next_request[p][j] = JW'(i);
        end
      end
    end
  end

  function automatic job_t after_job(input job_t [DEPTH:0] table_p, input job_t j);
    return (j < NONE) ? table_p[j] : NONE;
  endfunction

  // GHOST TAGS
  // Each queued chain, RAM read and data entry carries the checker's index
  // of its request, which moves down when the head request completes.
  job_t [1:0][CHAIN_D-1:0] chain_tag_q;
  job_t [1:0]              lookup_tag_q;
  job_t [1:0][ DATA_D-1:0] data_tag_q;
  job_t [1:0]              read_tag_q;
  logic                    pop;

  assign pop = queue_pop && !flush;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (dispatch && need[p]) begin
        lookup_tag_q[p] <= JW'(seg_count) - JW'(pop);
      end else begin
        lookup_tag_q[p] <= lookup_tag_q[p] - JW'(pop);
      end
      for (int c = 0; c < CHAIN_D; c++) begin
        if (lookup_wait[p] && (32'(chain_wr_ptr[p]) == c)) begin
          chain_tag_q[p][c] <= lookup_tag_q[p] - JW'(pop);
        end else begin
          chain_tag_q[p][c] <= chain_tag_q[p][c] - JW'(pop);
        end
      end
      for (int d = 0; d < DATA_D; d++) begin
        if (fresh[p] && (data_wr_ptr[p] == 2'(d))) begin
          data_tag_q[p][d] <= read_tag_q[p] - JW'(pop);
        end else begin
          data_tag_q[p][d] <= data_tag_q[p][d] - JW'(pop);
        end
      end
      if (grant[p]) begin
        read_tag_q[p] <= chain_tag_q[p][chain_rd_ptr[p]] - JW'(pop);
      end else begin
        read_tag_q[p] <= read_tag_q[p] - JW'(pop);
      end
    end
  end

  // QUEUES AGAINST THE CHECKER
  logic                   count_ok;
  logic       [REQ_D-1:0] req_ok;
  logic       [SEG_D-1:0] seg_ok;
  logic       [DEPTH-1:0] queue_ok;
  logic                   progress_ok;
  lst_rdreq_t             head;
  bin_index_t             current_bin;
  logic                   current_bank;

  assign head = requests[0];
  assign current_bin = bin_index_t'(head.bin) - bin_index_t'(head.rd_km1 && (check_done == '0));
  assign current_bank = current_bin[0];

  assign count_ok = (req_count <= 3'(REQ_D)) && (seg_count <= SEG_CW'(SEG_D))
                 && (seg_rd_ptr < SEG_AW'(SEG_D))
                 && (req_wr_ptr == req_rd_ptr + 2'(req_count))
                 && (32'(seg_wr_ptr) == slot(
      32'(seg_rd_ptr), 32'(seg_count), SEG_D
  )) && (queue_count == QW'(req_count) + QW'(seg_count));

  always_comb begin
    for (int k = 0; k < REQ_D; k++) begin
      req_ok[k] = (3'(k) >= req_count)
               || (req_mem[2'(req_rd_ptr + 2'(k))] == requests[QW'(seg_count) + QW'(k)]);
    end
    for (int k = 0; k < SEG_D; k++) begin
      seg_ok[k] = (SEG_CW'(k) >= seg_count) ||
          (seg_mem[slot(32'(seg_rd_ptr), k, SEG_D)] == segment(requests[k]));
    end
    for (int j = 0; j < DEPTH; j++) begin
      automatic bin_index_t k = bin_index_t'(requests[j].bin);
      queue_ok[j] = (QW'(j) >= queue_count) || ((requests[j].rd_k || requests[j].rd_km1)
          && (32'(requests[j].bin) < BINS)
          && (!requests[j].rd_k || occupied[k]) &&
          (!requests[j].rd_km1 || ((k != '0) && occupied[k-1'b1])));
    end
  end

  logic [1:0] head_needs;

  assign head_needs = (queue_count != '0) ? {needs(head, 1'b1), needs(head, 1'b0)} : '0;

  if (PAIR) begin : g_pair_progress
    logic [1:0] bank_progress_ok;
    logic [1:0] data_ready;
    logic       hold_ok;

    for (genvar p = 0; p < 2; p++) begin : g_bank
      logic [IW:0] next;

      assign next = {has_older[check_last_id[p]], older_id[check_last_id[p]]};
      assign data_ready[p] = data_count[p] != '0;
      assign bank_progress_ok[p] = (bank_done[p] == check_done[p])
          && !(check_done[p] && check_started[p])
          && (!(check_done[p] || check_started[p]) || (head_needs[p] && (seg_count != '0)))
          && (!check_started[p] || ((CNT_W'(check_last_id[p]) < layer_n)
              && (bin_index_t'(layer[check_last_id[p]].bin) == bank_bin(
          head, 1'(p)
      )) && next[IW]));
    end

    assign hold_ok = !hold || ((seg_count != '0) && (offer_held != '0)
        && ((offer_held & ~(head_needs & ~bank_done & data_ready)) == '0));
    assign progress_ok = (&bank_progress_ok) && hold_ok && !phase
        && ((queue_count == '0) || ((check_done | ~head_needs) != 2'b11));
  end else begin : g_lane_progress
    logic          check_phase;
    logic          started_any;
    logic [IW-1:0] last_id;
    logic [  IW:0] next;

    assign check_phase = |check_done;
    assign started_any = |check_started;
    assign last_id = check_last_id[current_bank];
    assign next = {has_older[last_id], older_id[last_id]};
    assign progress_ok = (phase == check_phase) && !hold && (bank_done == '0)
        && (check_done != 2'b11) && (check_started != 2'b11)
        && (!(check_phase || started_any) || (seg_count != '0))
        && (!check_phase || ((queue_count != '0) && head.rd_k && head.rd_km1
            && (check_done == (current_bank ? 2'b01 : 2'b10))))
        && (!started_any || ((queue_count != '0) && (check_started[current_bank])
            && (check_last_id[0] == check_last_id[1]) && (CNT_W'(last_id) < layer_n)
            && (bin_index_t'(layer[last_id].bin) == current_bin) && next[IW]));
  end

  // CHAINS PER BANK
  // Every bank walks one ordered list: what the reader has returned, the
  // data queue, the word on the RAM output, the chain in progress and the
  // queued chains. Each element either continues the hit before it with the
  // next older hit of its bin, or starts the next request that needs the
  // bank with the newest hit of its bin.
  logic [1:0][ DATA_D-1:0] data_ok;
  logic [1:0]              read_ok;
  logic [1:0]              cursor_ok;
  logic [1:0][CHAIN_D-1:0] chain_ok;
  logic [1:0]              pending_ok;
  logic [1:0]              tail_ok;
  logic [1:0]              room_ok;

  for (genvar p = 0; p < 2; p++) begin : g_bank
    always_comb begin
      logic                   cont;  // the last element left its chain open
      job_t                   job;
      logic     [     IW-1:0] id;
      logic                   done;  // bin K-1 of the head request is complete
      logic     [       IW:0] first;
      logic     [       IW:0] next;
      logic     [       IW:0] after;  // the hit after the element in its bin
      logic     [     IW-1:0] cursor;
      job_t                   chain_job;
      logic     [CHAIN_W-1:0] entry;
      logic     [ DATA_W-1:0] word;
      lst_hit_t               hit;
      logic                   hit_end;
      job_t                   tag;

      // what the reader has returned
      done = check_done[p];
      id   = check_last_id[p];
      if ((queue_count != '0) && check_started[p]) begin
        cont = 1'b1;
        job  = '0;
      end else begin
        cont = 1'b0;
        if ((queue_count != '0) && needs(head, 1'(p)) && !done) begin
          job = '0;
        end else begin
          job = next_request[p][0];
        end
      end

      // data queue
      for (int d = 0; d < DATA_D; d++) begin
        word = data_mem[p][2'(data_rd_ptr[p]+2'(d))];
        tag = data_tag_q[p][2'(data_rd_ptr[p]+2'(d))];
        hit = lst_hit_t'(word[DATA_W-1:1]);
        hit_end = word[0];
        next = cont ? {has_older[id], older_id[id]} : {occupied[bank_bin(requests[job], 1'(p))],
                                                       newest_id[bank_bin(requests[job], 1'(p))]};
        after = {has_older[hit.id[IW-1:0]], older_id[hit.id[IW-1:0]]};
        data_ok[p][d] = (3'(d) >= data_count[p]) ||
            (valid_hit(layer, layer_n, hit) && (hit.bin[0] == 1'(p)) && (tag == job) &&
             (job < JW'(seg_count)) && next[IW] && (hit.id[IW-1:0] == next[IW-1:0]) &&
             (hit_end == !after[IW]));
        if (3'(d) < data_count[p]) begin
          cont = !hit_end;
          id   = hit.id[IW-1:0];
          job  = hit_end ? after_job(next_request[p], tag) : tag;
        end
      end

      // word on the RAM output
      hit = read_hit[p];
      hit_end = read_end[p];
      tag = read_tag_q[p];
      next = cont ? {has_older[id], older_id[id]} : {occupied[bank_bin(requests[job], 1'(p))],
                                                     newest_id[bank_bin(requests[job], 1'(p))]};
      after = {has_older[hit.id[IW-1:0]], older_id[hit.id[IW-1:0]]};
      read_ok[p] = !fresh[p] ||
          ((read_buf[p] == proc_buf) && valid_hit(layer, layer_n, hit) && (hit.bin[0] == 1'(p)) &&
           (tag == job) && (job < JW'(seg_count)) && next[IW] && (hit.id[IW-1:0] == next[IW-1:0]) &&
           (hit_end == !after[IW]) && (hit_end || (read_next[p][IW-1:0] == after[IW-1:0])));
      if (fresh[p]) begin
        cont = !hit_end;
        id   = hit.id[IW-1:0];
        job  = hit_end ? after_job(next_request[p], tag) : tag;
      end

      // chain in progress
      cursor = fresh[p] ? read_next[p][IW-1:0] : pointer[p];
      next   = {has_older[id], older_id[id]};
      if (started[p]) begin
        cursor_ok[p] = cont && (chain_count[p] != '0) && next[IW] && (cursor == next[IW-1:0])
                    && (remain[p] == older_count[cursor]);
      end else begin
        cursor_ok[p] = !cont && ((chain_count[p] != '0) || lookup_wait[p] || (job == NONE)
            || (job >= JW'(seg_count)));
      end

      // queued chains
      chain_job = job;
      for (int c = 0; c < CHAIN_D; c++) begin
        entry = chain_mem[p][slot(32'(chain_rd_ptr[p]), c, CHAIN_D)];
        tag = chain_tag_q[p][slot(32'(chain_rd_ptr[p]), c, CHAIN_D)];
        first = {
          occupied[bank_bin(requests[tag], 1'(p))], newest_id[bank_bin(requests[tag], 1'(p))]
        };
        chain_ok[p][c] = (CH_CW'(c) >= chain_count[p]) || ((tag == chain_job)
            && (tag < JW'(seg_count)) && needs(requests[tag], 1'(p)) && first[IW] && (
            entry[CHAIN_W-1:IW] == first[IW-1:0]) && (entry[IW-1:0] == older_count[first[IW-1:0]]));
        if (CH_CW'(c) < chain_count[p]) begin
          chain_job = after_job(next_request[p], tag);
        end
      end
      // lookup in flight, its entry on the table output
      entry = lookup_entry[p];
      tag = lookup_tag_q[p];
      first = {occupied[bank_bin(requests[tag], 1'(p))], newest_id[bank_bin(requests[tag], 1'(p))]};
      pending_ok[p] = !lookup_wait[p] || ((lookup_buf[p] == proc_buf) && (tag == chain_job)
          && (tag < JW'(seg_count)) && needs(requests[tag], 1'(p)) && first[IW] &&
          (entry[CHAIN_W-1:IW] == first[IW-1:0]) && (entry[IW-1:0] == older_count[first[IW-1:0]]));
      if (lookup_wait[p]) begin
        chain_job = after_job(next_request[p], tag);
      end
      tail_ok[p] = ((chain_count[p] == '0) && !lookup_wait[p]) || (chain_job == NONE)
          || (chain_job >= JW'(seg_count));

      room_ok[p] = (3'(chain_count[p]) + 3'(lookup_wait[p]) <= 3'(CHAIN_D))
          && (data_count[p] <= 3'(DATA_D)) && (chain_rd_ptr[p] < CH_AW'(CHAIN_D))
          && (32'(chain_wr_ptr[p]) == slot(32'(chain_rd_ptr[p]), 32'(chain_count[p]), CHAIN_D)) &&
          (data_wr_ptr[p] == 2'(data_rd_ptr[p] + 2'(data_count[p]))) &&
          (4'(data_count[p]) + 4'(fresh[p]) <= 4'(DATA_D));
    end
  end

  // PROPERTIES
  // base_ok and bank_ok gather the properties for proofs split by bank
  logic       base_ok;
  logic [1:0] bank_ok;

  assign base_ok = count_ok && progress_ok && (&req_ok) && (&seg_ok) && (&queue_ok);
  assign bank_ok[0] = room_ok[0] && read_ok[0] && cursor_ok[0] && tail_ok[0] && (&data_ok[0])
      && (&chain_ok[0]) && pending_ok[0];
  assign bank_ok[1] = room_ok[1] && read_ok[1] && cursor_ok[1] && tail_ok[1] && (&data_ok[1])
      && (&chain_ok[1]) && pending_ok[1];

  p_counts :
  assert property (@(posedge clk) !rst_n || count_ok);
  p_progress :
  assert property (@(posedge clk) !rst_n || progress_ok);

  for (genvar k = 0; k < REQ_D; k++) begin : g_req
    p_request :
    assert property (@(posedge clk) !rst_n || req_ok[k]);
  end

  for (genvar k = 0; k < SEG_D; k++) begin : g_seg
    p_segment :
    assert property (@(posedge clk) !rst_n || seg_ok[k]);
  end

  for (genvar j = 0; j < DEPTH; j++) begin : g_queue
    p_queued :
    assert property (@(posedge clk) !rst_n || queue_ok[j]);
  end

  for (genvar p = 0; p < 2; p++) begin : g_check_bank
    p_room :
    assert property (@(posedge clk) !rst_n || room_ok[p]);
    p_read :
    assert property (@(posedge clk) !rst_n || read_ok[p]);
    p_cursor :
    assert property (@(posedge clk) !rst_n || cursor_ok[p]);
    p_tail :
    assert property (@(posedge clk) !rst_n || tail_ok[p]);
    p_pending :
    assert property (@(posedge clk) !rst_n || pending_ok[p]);
    for (genvar d = 0; d < DATA_D; d++) begin : g_data
      p_data :
      assert property (@(posedge clk) !rst_n || data_ok[p][d]);
    end
    for (genvar c = 0; c < CHAIN_D; c++) begin : g_chain
      p_chain :
      assert property (@(posedge clk) !rst_n || chain_ok[p][c]);
    end
  end

endmodule
