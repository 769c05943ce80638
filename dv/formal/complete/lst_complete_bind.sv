// Completion checkers bound into both engines and the event sequencer.
bind lst_engine lst_engine_complete_check #(.CFG(CFG)) u_complete_check (.*);

bind lst_evseq lst_evseq_complete_check u_complete_check (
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
