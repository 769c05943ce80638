// Reader invariants of every reader of the store u_store, against the order check u_check.
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    localparam int unsigned C = reader_copy(COPIES, LANE_READERS, r);
    localparam bit PAIR = r >= LANE_READERS;

    // response merge state of a lane or a pair reader
    logic       phase;
    logic [1:0] bank_done;
    logic       hold;
    logic [1:0] offer_held;

    if (PAIR) begin : g_pair
      assign phase      = 1'b0;
      assign bank_done  = u_store.g_reader[r].u_reader.g_pair.bank_done_q;
      assign hold       = u_store.g_reader[r].u_reader.g_pair.hold_q;
      assign offer_held = u_store.g_reader[r].u_reader.g_pair.offer_q;
    end else begin : g_lane
      assign phase      = u_store.g_reader[r].u_reader.g_lane.phase_q;
      assign bank_done  = '0;
      assign hold       = 1'b0;
      assign offer_held = '0;
    end

    lst_store_reader_inv #(
        .CFG  (CFG),
        .DEPTH(QUEUE),
        .PAIR (PAIR)
    ) u_inv (
        .clk(clk),
        .rst_n(rst_n),
        .proc_buf(proc_buf),
        .flush(rd_flush),
        .filled(filled),
        .hits(hits),
        .requests(u_check.g_reader[r].queue_q),
        .queue_count(u_check.g_reader[r].count_q),
        .check_started(u_check.g_reader[r].bank_started),
        .check_last_id(u_check.g_reader[r].bank_last_id),
        .check_done(u_check.g_reader[r].bank_done),
        .queue_pop(u_check.g_reader[r].pop),
        .req_mem({
          u_store.g_reader[r].u_reader.u_req_fifo.mem[3],
          u_store.g_reader[r].u_reader.u_req_fifo.mem[2],
          u_store.g_reader[r].u_reader.u_req_fifo.mem[1],
          u_store.g_reader[r].u_reader.u_req_fifo.mem[0]
        }),
        .req_rd_ptr(u_store.g_reader[r].u_reader.u_req_fifo.rd_ptr),
        .req_wr_ptr(u_store.g_reader[r].u_reader.u_req_fifo.wr_ptr),
        .req_count(u_store.g_reader[r].u_reader.u_req_fifo.count),
        .seg_mem({
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[4],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[3],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[2],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[1],
          u_store.g_reader[r].u_reader.u_seg_fifo.mem[0]
        }),
        .seg_rd_ptr(u_store.g_reader[r].u_reader.u_seg_fifo.rd_ptr),
        .seg_wr_ptr(u_store.g_reader[r].u_reader.u_seg_fifo.wr_ptr),
        .seg_count(u_store.g_reader[r].u_reader.u_seg_fifo.count),
        .phase(phase),
        .bank_done(bank_done),
        .hold(hold),
        .offer_held(offer_held),
        .dispatch(u_store.g_reader[r].u_reader.dispatch),
        .need(u_store.g_reader[r].u_reader.need),
        .chain_mem({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.mem[0],
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.mem[0]
        }),
        .chain_rd_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.rd_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.rd_ptr
        }),
        .chain_wr_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.wr_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.wr_ptr
        }),
        .chain_count({
          u_store.g_reader[r].u_reader.g_chain[1].u_chain_fifo.count,
          u_store.g_reader[r].u_reader.g_chain[0].u_chain_fifo.count
        }),
        .lookup_wait(u_store.g_reader[r].u_reader.lookup_wait_q),
        .lookup_buf(u_store.g_copy[C].u_copy.lookup_buf_q),
        .lookup_entry({
          u_store.g_reader[r].u_reader.lookup_head[1],
          u_store.g_reader[r].u_reader.lookup_remain[1],
          u_store.g_reader[r].u_reader.lookup_head[0],
          u_store.g_reader[r].u_reader.lookup_remain[0]
        }),
        .started({
          u_store.g_reader[r].u_reader.g_chain[1].started_q,
          u_store.g_reader[r].u_reader.g_chain[0].started_q
        }),
        .pointer({
          u_store.g_reader[r].u_reader.g_chain[1].pointer_q,
          u_store.g_reader[r].u_reader.g_chain[0].pointer_q
        }),
        .remain({
          u_store.g_reader[r].u_reader.g_chain[1].remain_q,
          u_store.g_reader[r].u_reader.g_chain[0].remain_q
        }),
        .data_mem({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[3],
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.mem[0],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[3],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[2],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[1],
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.mem[0]
        }),
        .data_rd_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.rd_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.rd_ptr
        }),
        .data_wr_ptr({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.wr_ptr,
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.wr_ptr
        }),
        .data_count({
          u_store.g_reader[r].u_reader.g_chain[1].u_data_fifo.count,
          u_store.g_reader[r].u_reader.g_chain[0].u_data_fifo.count
        }),
        .grant(u_store.reader_grant[r]),
        .fresh(u_store.fresh[r]),
        .read_hit(u_store.copy_hit[C]),
        .read_next(u_store.copy_next[C]),
        .read_end(u_store.g_copy[C].read_last_q),
        .read_buf(u_store.g_copy[C].u_copy.read_buf_q)
    );
  end
