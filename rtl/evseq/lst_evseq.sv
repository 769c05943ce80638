// Event sequencer: buffer ownership, processing start, cut and commit binding.
module lst_evseq
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // ingest
    input  logic         [LAYERS-1:0] hdr_valid,
    input  tag_t         [LAYERS-1:0] hdr_tag,
    input  logic         [LAYERS-1:0] hdr_first,   // layer has accepted no header since reset
    output logic         [LAYERS-1:0] hdr_grant,
    input  logic         [LAYERS-1:0] evt_valid,
    input  lst_ing_evt_t [LAYERS-1:0] evt,
    output ver_t         [       1:0] buf_version,

    // stores
    output logic proc_valid,
    output logic proc_buf,
    output logic rd_flush,

    // engines
    output logic             ev_start,
    output lst_evctx_t       ev_ctx,
    output logic             ev_cut,
    input  logic       [1:0] ev_done,

    // dedup finished emitting an event
    input logic ev_emitted,

    // table commit
    input  logic commit_pending,
    input  ver_t tab_version,
    output logic commit_bind,
    output logic idle
);

  localparam int unsigned QUEUE_DEPTH = 4;  // events waiting to start
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned EMIT_W = $clog2(DEDUP_BUFFERS + 1);

  if (CFG.hit_count >= (1 << CNT_W)) begin : g_count_check
    $error("lst_evseq: hit_count %0d does not fit the hit counts", CFG.hit_count);
  end

  // OWNER OF EACH BUFFER
  typedef struct packed {
    tag_t              tag;
    ver_t              version;
    logic [LAYERS-1:0] bad;
    logic [LAYERS-1:0] trunc;
    cnt_t [LAYERS-1:0] hits;
  } record_t;

  // The owning tag stays after its event has left, for the header checks
  // and the commit rule, and only reset frees a buffer. Whether the event
  // still needs the buffer is kept apart, in in_use_q.
  typedef struct packed {
    logic              owned;
    logic              unconfirmed;  // opened by a layer's first header, joined by no other
    logic [LAYERS-1:0] joined;       // layer header accepted for this owner
    logic [LAYERS-1:0] closed;
    record_t           rec;
  } owner_t;

  // PROCESSING ORDER
  // An entry either points at a live owner or, once that owner was cut
  // before its start, carries the frozen context and no longer needs the
  // buffer.
  typedef struct packed {
    logic       cut;
    logic       buf_sel;
    lst_evctx_t ctx;
  } entry_t;

  typedef logic [1:0] buffers_t;  // one bit per buffer

  function automatic lst_evctx_t context_of(record_t rec, logic buf_sel, logic cut);
    context_of = '{
        tag: rec.tag,
        version: rec.version,
        buf_sel: buf_sel,
        malformed: |rec.bad,
        cut: cut,
        layer_bad: rec.bad,
        layer_trunc: rec.trunc,
        hits: rec.hits
    };
  endfunction

  // Against an owning tag, a tag 1 to TAG_OLD behind is old, one 1 to 127
  // ahead is ahead, and any other but the owner's own is far. Ahead and far
  // tags are newer.
  function automatic logic old_for(tag_t owner, tag_t header);
    tag_t behind;
    behind  = owner - header;
    old_for = (behind != '0) && (behind <= tag_t'(TAG_OLD));
  endfunction

  function automatic logic ahead_of(tag_t later, tag_t earlier);
    tag_t step;
    step     = later - earlier;
    ahead_of = (step != '0) && !step[TAG_W-1];
  endfunction

  function automatic logic newer_than(tag_t owner, tag_t header);
    newer_than = (header != owner) && !old_for(owner, header);
  endfunction

  function automatic logic version_ahead_of(ver_t later, ver_t earlier);
    ver_t step;
    step             = later - earlier;
    version_ahead_of = (step != '0) && !step[VER_W-1];
  endfunction

  owner_t   [            1:0] owner_q;
  owner_t   [            1:0] owner_d;
  logic     [            1:0] in_use_q;  // owner's event waits or runs
  logic     [            1:0] in_use_d;
  entry_t   [QUEUE_DEPTH-1:0] queue_q;
  entry_t   [QUEUE_DEPTH-1:0] queue_d;
  logic     [    COUNT_W-1:0] count_q;
  logic     [    COUNT_W-1:0] count_d;
  logic                       busy_q;  // a processing event holds its buffer
  logic                       busy_d;
  logic                       busy_buf_q;
  logic                       busy_buf_d;
  logic     [            1:0] engine_open_q;  // started event not yet released, per engine
  logic     [            1:0] engine_open_d;
  logic     [     EMIT_W-1:0] emit_open_q;  // started events not yet emitted, one per dedup buffer
  logic     [     EMIT_W-1:0] emit_open_d;
  ver_t     [     LAYERS-1:0] layer_version_q;  // version of each layer's last event
  ver_t     [     LAYERS-1:0] layer_version_d;
  ver_t                       new_version;
  buffers_t [     LAYERS-1:0] earlier_q;  // owner older than the layer's last event
  buffers_t [     LAYERS-1:0] earlier_d;
  buffers_t                   latest_q;  // buffers taken in the last cycle that took one
  buffers_t                   latest_d;

  assign new_version = tab_version + ver_t'(commit_bind);

  // START
  // Decided on the registered state alone to keep it off the header path.
  // A header that takes the head's buffer in the same cycle turns the start
  // into the start of a cut event. Every started event holds a dedup buffer
  // until its trailer is emitted.
  entry_t       head;
  logic   [1:0] engine_left;
  logic         engines_free;
  logic         dedup_free;
  logic         start;
  logic         start_live;
  logic         head_bad;
  logic         next_cut;  // the head once this cycle's start is done
  logic         next_buf;
  logic         head_open;  // that head still owns its buffer and is not filled

  assign head = queue_q[0];
  assign engine_left = engine_open_q & ~ev_done;
  assign engines_free = (engine_left == '0);
  assign dedup_free = (emit_open_q < EMIT_W'(DEDUP_BUFFERS)) || ev_emitted;
  assign start = (count_q != '0) && engines_free && dedup_free &&
      (head.cut || (&owner_q[head.buf_sel].closed));
  assign start_live = start && !head.cut;
  assign head_bad = |owner_q[head.buf_sel].rec.bad;
  assign next_cut = start ? queue_q[1].cut : queue_q[0].cut;
  assign next_buf = start ? queue_q[1].buf_sel : queue_q[0].buf_sel;
  assign head_open = (count_q > COUNT_W'(start)) && !next_cut && !(&owner_q[next_buf].closed);

  // RELEASE AND CLOSES
  // A close counts for the owner at the start of the cycle, unless a header
  // of a lower layer takes the buffer first (see CLOSES BEFORE A TAKE)
  logic [1:0]             released;  // both engines done with the buffer
  logic [1:0]             held;  // processing event keeps the buffer
  logic [1:0]             vacated;  // the owner's event leaves the buffer
  logic [1:0][LAYERS-1:0] close_hit;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      released[b]   = busy_q && engines_free && (busy_buf_q == 1'(b));
      held[b]       = busy_q && !engines_free && (busy_buf_q == 1'(b));
      vacated[b]    = released[b] || (start_live && head_bad && (head.buf_sel == 1'(b)));
      for (int j = 0; j < LAYERS; j++) begin
        close_hit[b][j] = evt_valid[j] && (evt[j].kind != ING_OPEN) && (evt[j].tag[0] == 1'(b)) &&
            owner_q[b].owned && (owner_q[b].rec.tag == evt[j].tag) && owner_q[b].joined[j] &&
            !owner_q[b].closed[j];
      end
    end
  end

  // HEADER COMPARES
  // A header may not join an event that was opened before its layer's last
  // one and has another table version. A link that resynchronizes behind
  // its last tag can meet such an event after its layer has loaded newer
  // tables. The rule compares opening order, not the distance of versions,
  // because any number of commits can bind while nothing is in flight.
  //
  // A far tag does not take an owner that its layer joined, that is filled
  // and whose event still uses the buffer, because that is a link back
  // from a resynchronization onto a stale tag. The state read is the one at
  // the start of the cycle, and an owner opened in the cycle is never filled.
  logic [LAYERS-1:0]             parity;
  logic [LAYERS-1:0]             same_owner;  // header tag owns its buffer
  logic [LAYERS-1:0]             older_version;  // owner is older and of another version
  logic [LAYERS-1:0]             after_owner;  // buffer free, or owned by a tag it may take
  logic [LAYERS-1:0]             lone_owner;  // owner unconfirmed, of another tag, not joined
  logic [LAYERS-1:0]             after_owners;  // newer than the owners of both buffers
  logic [LAYERS-1:0][LAYERS-1:0] same_tag;  // [i][j]: header j has the tag of header i
  logic [LAYERS-1:0][LAYERS-1:0] after_tag;  // [i][j]: header j is newer than header i

  always_comb begin
    owner_t owner;
    logic   kept;
    for (int j = 0; j < LAYERS; j++) begin
      parity[j] = hdr_tag[j][0];
      owner = owner_q[parity[j]];
      older_version[j] = earlier_q[j][parity[j]] && (owner.rec.version != layer_version_q[j]);
      same_owner[j] = owner.owned && (owner.rec.tag == hdr_tag[j]) && !owner.joined[j] &&
          !older_version[j];
      kept = owner.joined[j] && (&owner.closed) && in_use_q[parity[j]];
      after_owner[j] = !owner.owned || ahead_of(hdr_tag[j], owner.rec.tag) ||
          (newer_than(owner.rec.tag, hdr_tag[j]) && !kept);
      lone_owner[j] = owner.unconfirmed && (owner.rec.tag != hdr_tag[j]) && !owner.joined[j];
      after_owners[j] = (!owner_q[0].owned || newer_than(owner_q[0].rec.tag, hdr_tag[j])) &&
          (!owner_q[1].owned || newer_than(owner_q[1].rec.tag, hdr_tag[j]));
      for (int i = 0; i < LAYERS; i++) begin
        same_tag[i][j]  = (hdr_tag[i] == hdr_tag[j]);
        after_tag[i][j] = newer_than(hdr_tag[i], hdr_tag[j]);
      end
    end
  end

  // HEADER RESOLUTION
  // Headers are taken in layer order. A header compares with the last
  // header that took its buffer this cycle, or else with the registered
  // owner, so the chain carries single bits only. An owner stays
  // unconfirmed through the cycle until another layer joins it, and a
  // header of another tag from any other layer takes it, whatever the
  // distance of the tags.
  // While the head waits for a layer, the last place in the queue is kept
  // for a header that takes the head's buffer. Without it, a full queue
  // would refuse the only header that can cut the head, and nothing would
  // start again. The head here is the one left after this cycle's start,
  // or else the first event opened in this cycle.
  logic [ LAYERS-1:0]              take;
  logic [ LAYERS-1:0]              join_owner;
  logic [ LAYERS-1:0][COUNT_W-1:0] rank;  // takes before this one
  logic [ LAYERS-1:0]              room;  // bit k: a k+1-th new event fits
  logic [COUNT_W-1:0]              taken;

  always_comb begin
    for (int k = 0; k < LAYERS; k++) begin
      room[k] = (k + int'(count_q) < QUEUE_DEPTH + int'(start));
    end
  end

  always_comb begin
    logic [LAYERS-1:0] took;
    logic [LAYERS-1:0] room_left;
    logic              empty;
    logic              reserved;
    logic              kept_buf;
    logic [LAYERS-1:0] joined_now;
    logic              joinable;
    logic              takeable;
    logic              lone;
    logic              fits;
    took       = '0;
    joined_now = '0;
    room_left  = room;
    empty      = (count_q == COUNT_W'(start));
    reserved   = head_open;
    kept_buf   = next_buf;
    taken      = '0;
    for (int j = 0; j < LAYERS; j++) begin
      joinable = same_owner[j];
      takeable = after_owner[j];
      lone     = lone_owner[j];
      for (int i = 0; i < j; i++) begin
        if (parity[i] == parity[j]) begin
          if (took[i]) begin
            joinable = same_tag[i][j];
            takeable = after_tag[i][j];
            lone     = hdr_first[i] && !same_tag[i][j];
          end else if (joined_now[i]) begin
            lone = 1'b0;
          end
        end
      end
      fits          = (reserved && (parity[j] != kept_buf)) ? room_left[1] : room_left[0];
      join_owner[j] = hdr_valid[j] && joinable;
      joined_now[j] = join_owner[j];
      took[j]       = hdr_valid[j] && (takeable || lone) && fits;
      if (took[j]) begin
        room_left = room_left >> 1;
        if (empty) begin
          empty    = 1'b0;
          reserved = 1'b1;
          kept_buf = parity[j];
        end else if (parity[j] == kept_buf) begin
          reserved = 1'b0;
        end
      end
      rank[j] = taken;
      taken   = taken + COUNT_W'(took[j]);
    end
    take = took;
  end

  assign hdr_grant = take | join_owner;

  // NEW OWNERS
  logic   [       1:0]             unconfirmed_next;
  logic   [       1:0]             taken_buf;
  tag_t   [       1:0]             new_tag;
  logic   [       1:0][LAYERS-1:0] joined_next;
  logic   [LAYERS-1:0]             cut_later;  // a later header takes the same buffer
  entry_t [LAYERS-1:0]             new_entry;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      taken_buf[b]        = 1'b0;
      new_tag[b]          = owner_q[b].rec.tag;
      joined_next[b]      = owner_q[b].joined;
      unconfirmed_next[b] = owner_q[b].unconfirmed;
      for (int j = 0; j < LAYERS; j++) begin
        if (parity[j] == 1'(b)) begin
          if (take[j]) begin
            taken_buf[b]        = 1'b1;
            new_tag[b]          = hdr_tag[j];
            joined_next[b]      = LAYERS'(1) << j;
            unconfirmed_next[b] = hdr_first[j];
          end else if (join_owner[j]) begin
            joined_next[b][j]   = 1'b1;
            unconfirmed_next[b] = 1'b0;
          end
        end
      end
    end
    for (int j = 0; j < LAYERS; j++) begin
      cut_later[j] = 1'b0;
      for (int k = j + 1; k < LAYERS; k++) begin
        if (take[k] && (parity[k] == parity[j])) cut_later[j] = 1'b1;
      end
      new_entry[j]             = '0;
      new_entry[j].cut         = cut_later[j];
      new_entry[j].buf_sel     = parity[j];
      new_entry[j].ctx.tag     = hdr_tag[j];
      new_entry[j].ctx.version = new_version;
      new_entry[j].ctx.buf_sel = parity[j];
      new_entry[j].ctx.cut     = 1'b1;
    end
  end

  // CLOSES BEFORE A TAKE
  // Words of one cycle act in layer order, and a layer closes its own event
  // before its header is judged. A cut event therefore keeps the closes of
  // the layers up to the first header that takes its buffer, and loses those
  // of the layers above it. An owner that keeps its buffer keeps every close.
  logic    [1:0][LAYERS-1:0] taken_before;  // a lower layer took the buffer this cycle
  record_t [1:0]             rec_closed;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      rec_closed[b] = owner_q[b].rec;
      for (int j = 0; j < LAYERS; j++) begin
        taken_before[b][j] = 1'b0;
        for (int i = 0; i < j; i++) begin
          if (take[i] && (parity[i] == 1'(b))) taken_before[b][j] = 1'b1;
        end
        if (close_hit[b][j] && !taken_before[b][j]) begin
          rec_closed[b].bad[j]   = (evt[j].kind == ING_ABORT);
          rec_closed[b].trunc[j] = evt[j].truncated;
          rec_closed[b].hits[j]  = evt[j].hits;
        end
      end
    end
  end

  // NEXT STATE
  logic                         cut_d;
  lst_evctx_t                   start_ctx_d;
  entry_t     [QUEUE_DEPTH-1:0] converted;
  logic       [    COUNT_W-1:0] kept;

  always_comb begin
    // buffers
    for (int b = 0; b < 2; b++) begin
      owner_d[b]             = owner_q[b];
      owner_d[b].rec         = rec_closed[b];
      owner_d[b].closed      = owner_q[b].closed | close_hit[b];
      owner_d[b].joined      = joined_next[b];
      owner_d[b].unconfirmed = unconfirmed_next[b];
      in_use_d[b]            = in_use_q[b] && !vacated[b];
      if (taken_buf[b]) begin
        owner_d[b]             = '0;
        owner_d[b].owned       = 1'b1;
        owner_d[b].unconfirmed = unconfirmed_next[b];
        owner_d[b].joined      = joined_next[b];
        owner_d[b].rec.tag     = new_tag[b];
        owner_d[b].rec.version = new_version;
        in_use_d[b]            = 1'b1;
      end
    end

    // processing buffer
    cut_d      = |(taken_buf & held);
    busy_d     = busy_q && !engines_free && !cut_d;
    busy_buf_d = busy_buf_q;
    if (start_live && !head_bad && !taken_buf[head.buf_sel]) begin
      busy_d     = 1'b1;
      busy_buf_d = head.buf_sel;
    end

    // start context
    if (head.cut) start_ctx_d = head.ctx;
    else if (taken_buf[head.buf_sel])
      start_ctx_d = context_of(rec_closed[head.buf_sel], head.buf_sel, 1'b1);
    else start_ctx_d = context_of(owner_q[head.buf_sel].rec, head.buf_sel, 1'b0);

    // queue: freeze owners that lose their buffer, pop, then append
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      converted[s] = queue_q[s];
      if ((COUNT_W'(s) < count_q) && !queue_q[s].cut && taken_buf[queue_q[s].buf_sel]) begin
        converted[s].cut = 1'b1;
        converted[s].ctx = context_of(rec_closed[queue_q[s].buf_sel], queue_q[s].buf_sel, 1'b1);
      end
    end
    kept = count_q - COUNT_W'(start);
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      if (!start) queue_d[s] = converted[s];
      else if (s + 1 < QUEUE_DEPTH) queue_d[s] = converted[s+1];
      else queue_d[s] = '0;
      for (int j = 0; j < LAYERS; j++) begin
        if (take[j] && ((kept + rank[j]) == COUNT_W'(s))) queue_d[s] = new_entry[j];
      end
    end
    count_d = kept + taken;

    // engines and output stage
    engine_open_d = start ? 2'b11 : engine_left;
    emit_open_d = emit_open_q - EMIT_W'(ev_emitted && (emit_open_q != '0)) + EMIT_W'(start);

    // versions the ingest units see for the headers of this cycle
    for (int b = 0; b < 2; b++) begin
      buf_version[b] = taken_buf[b] ? new_version : owner_q[b].rec.version;
    end
    for (int j = 0; j < LAYERS; j++) begin
      layer_version_d[j] = hdr_grant[j] ? buf_version[parity[j]] : layer_version_q[j];
    end

    // opening order against each layer's last event
    latest_d = (taken_buf != '0) ? taken_buf : latest_q;
    for (int j = 0; j < LAYERS; j++) begin
      earlier_d[j] = earlier_q[j] & ~taken_buf;
      if (hdr_grant[j]) begin
        earlier_d[j][parity[j]]  = 1'b0;
        earlier_d[j][!parity[j]] = owner_q[!parity[j]].owned && !latest_d[!parity[j]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q         <= '0;
      in_use_q        <= '0;
      queue_q         <= '0;
      count_q         <= '0;
      busy_q          <= 1'b0;
      busy_buf_q      <= 1'b0;
      engine_open_q   <= '0;
      emit_open_q     <= '0;
      layer_version_q <= '0;
      earlier_q       <= '0;
      latest_q        <= '0;
    end else begin
      owner_q         <= owner_d;
      in_use_q        <= in_use_d;
      queue_q         <= queue_d;
      count_q         <= count_d;
      busy_q          <= busy_d;
      busy_buf_q      <= busy_buf_d;
      engine_open_q   <= engine_open_d;
      emit_open_q     <= emit_open_d;
      layer_version_q <= layer_version_d;
      earlier_q       <= earlier_d;
      latest_q        <= latest_d;
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_start <= 1'b0;
      ev_ctx   <= '0;
      ev_cut   <= 1'b0;
    end else begin
      ev_start <= start;
      ev_cut   <= cut_d;
      if (start) ev_ctx <= start_ctx_d;
    end
  end

  assign rd_flush = ev_cut;
  assign proc_valid = busy_q;
  assign proc_buf = busy_buf_q;
  // A lost event lets one link open a later tag before the commit and the
  // others open the lost tag after it. Binding only to tags newer than both
  // owners keeps the lost tag on the old version, so no link meets an old
  // version after a new one.
  assign commit_bind = commit_pending && (take != '0) && ((take & ~after_owners) == '0);
  // A header taken this cycle opens an event under the old version, so the
  // register block must not apply a commit at once in that cycle
  assign idle = (in_use_q == '0) && (count_q == '0) &&
      (engine_open_q == '0) && (emit_open_q == '0) && (take == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [       1:0][COUNT_W-1:0] live_entries;
  logic [       1:0]              version_ahead;  // owner b has the newer version
  logic [       1:0]              joined_one;
  logic [LAYERS-1:0]              old_header;  // 1 to TAG_OLD behind its registered owner
  logic [LAYERS-1:0]              ahead_header;  // 1 to 127 ahead of it

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      version_ahead[b] = version_ahead_of(owner_q[b].rec.version, owner_q[1-b].rec.version);
      joined_one[b] = $onehot(owner_q[b].joined);
    end
    for (int j = 0; j < LAYERS; j++) begin
      old_header[j]   = old_for(owner_q[parity[j]].rec.tag, hdr_tag[j]);
      ahead_header[j] = ahead_of(hdr_tag[j], owner_q[parity[j]].rec.tag);
    end
  end

  always_comb begin
    live_entries = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if ((COUNT_W'(i) < count_q) && !queue_q[i].cut) begin
        live_entries[queue_q[i].buf_sel] = live_entries[queue_q[i].buf_sel] + 1'b1;
      end
    end
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (hdr_grant & ~hdr_valid) == '0);
  a_done_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_done & ~engine_open_q) == '0);
  a_emit_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) ev_emitted |-> emit_open_q != '0);
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(QUEUE_DEPTH));
  a_busy_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_q |-> in_use_q[busy_buf_q] && (&owner_q[busy_buf_q].closed) && !(|owner_q[busy_buf_q].rec.bad));
  a_busy_engines :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> engine_open_q != '0);
  a_start_cut_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_start && ev_cut));
  a_cut_drops_proc :
  assert property (@(posedge clk) disable iff (!rst_n) ev_cut |-> !proc_valid);
  a_full_head_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_q == COUNT_W'(QUEUE_DEPTH) |-> head.cut || (&owner_q[head.buf_sel].closed));

  for (genvar b = 0; b < 2; b++) begin : g_owner_check
    a_owner_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_use_q[b] && !(busy_q && (busy_buf_q == 1'(b))) |-> live_entries[b] == COUNT_W'(1));
    a_unused_unqueued :
    assert property (@(posedge clk) disable iff (!rst_n) !in_use_q[b] |-> live_entries[b] == '0);
    a_in_use_owned :
    assert property (@(posedge clk) disable iff (!rst_n) in_use_q[b] |-> owner_q[b].owned);
    // A header of a tag that has left must never join it again
    a_left_filled :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner_q[b].owned && !in_use_q[b] |-> &owner_q[b].joined);
    a_closed_joined :
    assert property (@(posedge clk) disable iff (!rst_n)
      (owner_q[b].closed & ~owner_q[b].joined) == '0);
    // Of two events in flight, the one with the newer version was opened last
    a_version_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_use_q[0] && in_use_q[1] && version_ahead[b] |-> latest_q == (2'b01 << b));
    a_unconfirmed_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner_q[b].unconfirmed |-> owner_q[b].owned && joined_one[b]);
  end

  // A layer never joins an event older than its last one on another version
  for (genvar j = 0; j < LAYERS; j++) begin : g_layer_check
    a_join_version :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_grant[j] && !take[j] && !taken_buf[parity[j]] && earlier_q[j][parity[j]] |->
        owner_q[parity[j]].rec.version == layer_version_q[j]);
    a_earlier_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      (earlier_q[j] & ~{owner_q[1].owned, owner_q[0].owned}) == '0);
    a_earlier_one :
    assert property (@(posedge clk) disable iff (!rst_n) earlier_q[j] != 2'b11);
    // A header ends its layer's open event as malformed before it is judged
    a_header_close_bad :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[j] && evt_valid[j] |-> evt[j].kind == ING_ABORT);
    // A tag up to TAG_OLD behind a confirmed owner never reopens it, and a
    // layer that joined a filled event in use is granted only a tag ahead
    a_old_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_grant[j] && !taken_before[parity[j]][j] && owner_q[parity[j]].owned
        && !owner_q[parity[j]].unconfirmed |-> !old_header[j]);
    a_kept_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_grant[j] && !taken_before[parity[j]][j] && owner_q[parity[j]].joined[j]
        && (&owner_q[parity[j]].closed) && in_use_q[parity[j]] |-> ahead_header[j]);
  end
  a_latest_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (latest_q & ~{owner_q[1].owned, owner_q[0].owned}) == '0);
`endif

endmodule
