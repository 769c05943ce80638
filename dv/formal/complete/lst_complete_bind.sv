// Completion checkers bound into both engines, the event sequencer and duplicate removal.
bind lst_engine lst_engine_complete_check #(.CFG(CFG)) u_complete_check (.*);

// The emission bound E counts from the cycle after the later ev_done, when
// the checker first sees both engines idle. The end marker reaches dedup 17
// cycles after ev_done through the fitter (in the cycle of ev_done without
// it), the header leaves 4 cycles later and the trailer 2n + 5 cycles after
// the header (n + 3 without duplicate removal), with n at the candidate
// cap. That is 281 cycles in the default build and 134 in the minimal one.
bind lst_evseq lst_evseq_complete_check #(
    .EMIT_BOUND((CFG.fit_en ? 16 + 4 : 4 - 1)
        + (CFG.dedup_en ? 2 * CFG.cand_count + 5 : CFG.cand_count + 3))
) u_complete_check (
    .clk(clk),
    .rst_n(rst_n),
    .ev_start(ev_start),
    .ev_done(ev_done),
    .ev_emitted(ev_emitted),
    .start(start),
    .queue_count(count_q),
    .queue_cut({queue_q[3].cut, queue_q[2].cut, queue_q[1].cut, queue_q[0].cut}),
    .queue_buf({queue_q[3].buf_sel, queue_q[2].buf_sel, queue_q[1].buf_sel, queue_q[0].buf_sel}),
    .owner_full({
      owner_q[1].owned && (&owner_q[1].closed), owner_q[0].owned && (&owner_q[0].closed)
    })
);

bind lst_dedup lst_dedup_emit_check #(
    .CFG   (CFG),
    .item_t(item_t)
) u_emit_check (.*);
