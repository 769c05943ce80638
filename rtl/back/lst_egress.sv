// Output framing and the backpressure buffer.
module lst_egress
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    parameter type item_t = lst_item_t
) (
    input logic clk,
    input logic rst_n,

    input logic  in_valid,
    input item_t in,

    output logic        m_tvalid,
    input  logic        m_tready,
    output logic [63:0] m_tdata,
    output logic        m_tlast,

    output logic        stat_valid,
    output lst_evstat_t stat
);

  localparam int unsigned ROWS = CFG.egress_rows;
  localparam int unsigned AW = $clog2(ROWS);
  localparam int unsigned UW = $clog2(ROWS + 1);
  localparam int unsigned WORDS = 3;  // banks, one per track word
  localparam int unsigned WORD_W = 64;

  // WORD LAYOUTS
  // Each word takes only some fields of its item.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] header_word(input lst_mark_t mark);
    logic [WORD_W-1:0] word;
    word        = '0;
    word[63:61] = OUT_HEADER;
    word[60:53] = mark.ctx.tag;
    word[52:45] = mark.ctx.version;
    word[44]    = mark.ctx.malformed;
    word[43]    = mark.ctx.cut || mark.flags.cut;
    word[42:37] = mark.ctx.layer_trunc;
    word[36:31] = mark.ctx.layer_bad;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] trailer_word(input lst_mark_t mark, input cnt_t tracks,
                                                     input logic full);
    logic [WORD_W-1:0] word;
    word        = '0;
    word[63:61] = OUT_TRAILER;
    word[60:53] = mark.ctx.tag;
    word[52:45] = tracks;
    word[44:37] = mark.prefix[0];
    word[36:29] = mark.prefix[1];
    word[28]    = mark.ctx.cut || mark.flags.cut;
    word[27]    = mark.flags.cand_trunc;
    word[26]    = full;
    word[25]    = mark.ctx.malformed;
    word[24]    = |mark.ctx.layer_trunc;
    word[23:16] = mark.cands;
    word[15]    = mark.flags.item_trunc;
    return word;
  endfunction

  function automatic logic [WORDS-1:0][WORD_W-1:0] track_words(input lst_cand_t cand);
    logic [WORDS-1:0][WORD_W-1:0] words;
    words           = '0;
    words[0][63:61] = OUT_TRACK0;
    words[0][60]    = cand.engine;
    words[0][59:52] = cand.seed_idx;
    words[0][51:45] = cand.road;
    words[0][44:36] = cand.ka;
    words[0][35:27] = cand.kb;
    words[0][26:18] = cand.kc;
    words[0][17:0]  = cand.par.curv;
    words[1][63:61] = OUT_TRACK1;
    words[1][60:43] = cand.par.phi0;
    words[1][42:25] = cand.par.z0;
    words[1][24:7]  = cand.par.tanl;
    words[1][6:1]   = cand.mask;
    words[2][63:61] = OUT_TRACK2;
    words[2][60:45] = cand.chi2;
    for (int l = 0; l < LAYERS; l++) begin
      words[2][ID_W*l+:ID_W] = cand.mask[l] ? cand.id[l] : '0;
    end
    return words;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT REGISTER
  logic  in_q_valid;
  item_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q_valid <= 1'b0;
    end else begin
      in_q_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_q <= in;
  end

  // WRITE SIDE
  // An accepted event holds one row for its trailer from its header on, so
  // a track needs two free rows and the trailer always finds one.
  logic [   UW-1:0]             used;  // rows written and not yet sent
  logic [   UW-1:0]             unread;  // rows written and not yet read from the banks
  logic [   AW-1:0]             wr_row;
  logic                         ev_open;  // header written, trailer row reserved
  logic                         ev_full;  // a track found no row
  cnt_t                         ev_tracks;
  logic                         free_row;
  logic                         rd_issue;
  logic                         last_word;

  logic                         is_start;
  logic                         is_cand;
  logic                         is_end;
  logic                         head_room;
  logic                         track_room;
  logic                         write_head;
  logic                         write_track;
  logic                         write_tail;
  logic                         row_we;
  logic [WORDS-1:0][WORD_W-1:0] row_data;
  logic [WORDS-1:0]             bank_we;

  assign is_start    = in_q_valid && (in_q.kind == ITEM_START);
  assign is_cand     = in_q_valid && (in_q.kind == ITEM_CAND);
  assign is_end      = in_q_valid && (in_q.kind == ITEM_END);
  assign head_room   = used <= UW'(ROWS - 2);
  assign track_room  = used <= UW'(ROWS - 2);
  assign write_head  = is_start && head_room;
  assign write_track = is_cand && ev_open && !ev_full && track_room;
  assign write_tail  = is_end && ev_open;
  assign row_we      = write_head || write_track || write_tail;
  assign bank_we     = write_track ? '1 : WORDS'(row_we);

  always_comb begin
    row_data = track_words(in_q.cand);
    if (write_head) row_data[0] = header_word(in_q.mark);
    if (write_tail) row_data[0] = trailer_word(in_q.mark, ev_tracks, ev_full);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used       <= '0;
      unread     <= '0;
      wr_row     <= '0;
      ev_open    <= 1'b0;
      ev_full    <= 1'b0;
      ev_tracks  <= '0;
      stat_valid <= 1'b0;
      stat       <= '0;
    end else begin
      used   <= used + UW'(row_we) - UW'(free_row);
      unread <= unread + UW'(row_we) - UW'(rd_issue && last_word);
      if (row_we) wr_row <= (wr_row == AW'(ROWS - 1)) ? '0 : wr_row + 1'b1;

      if (is_start) begin
        ev_open   <= head_room;
        ev_full   <= 1'b0;
        ev_tracks <= '0;
      end
      if (write_track) ev_tracks <= ev_tracks + 1'b1;
      if (is_cand && ev_open && !track_room) ev_full <= 1'b1;
      if (is_end) ev_open <= 1'b0;

      // One report per event, at its trailer
      stat_valid <= is_end;
      if (is_end) begin
        stat                      <= '0;
        stat.dropped              <= !ev_open;
        stat.mark                 <= in_q.mark;
        stat.mark.tracks          <= ev_open ? ev_tracks : '0;
        stat.mark.flags.egr_trunc <= ev_open && ev_full;
      end
    end
  end

  // ROW BANKS
  logic [   AW-1:0]             rd_row;
  logic [      1:0]             rd_word;
  logic [WORDS-1:0][WORD_W-1:0] bank_rdata;
  logic                         row_is_track[ROWS];

  for (genvar w = 0; w < WORDS; w++) begin : g_bank
    lst_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .re   (rd_issue && (rd_word == 2'(w))),
        .raddr(rd_row),
        .rdata(bank_rdata[w]),
        .we   (bank_we[w]),
        .waddr(wr_row),
        .wdata(row_data[w])
    );
  end

  always_ff @(posedge clk) begin
    if (row_we) row_is_track[wr_row] <= write_track;
  end

  // READ SIDE
  // One word per cycle. The RAM output register holds the word on the bus
  // while the sink stalls, because no read is issued then. A row is freed
  // when its last word is sent, so the capacity does not depend on the
  // output register.
  logic [1:0] out_word;
  logic       out_row_end;

  assign rd_issue  = (unread != '0) && (!m_tvalid || m_tready);
  assign last_word = !row_is_track[rd_row] || (rd_word == 2'(WORDS - 1));
  assign free_row  = m_tvalid && m_tready && out_row_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_row      <= '0;
      rd_word     <= '0;
      m_tvalid    <= 1'b0;
      out_word    <= '0;
      out_row_end <= 1'b0;
    end else begin
      if (rd_issue) begin
        out_word    <= rd_word;
        out_row_end <= last_word;
        if (last_word) begin
          rd_word <= '0;
          rd_row  <= (rd_row == AW'(ROWS - 1)) ? '0 : rd_row + 1'b1;
        end else begin
          rd_word <= rd_word + 1'b1;
        end
      end
      if (rd_issue) m_tvalid <= 1'b1;
      else if (m_tready) m_tvalid <= 1'b0;
    end
  end

  assign m_tdata = bank_rdata[out_word];
  // The row RAM is never reset, so TLAST is qualified by TVALID to leave
  // reset known.
  assign m_tlast = m_tvalid && (out_word == '0) && (m_tdata[63:61] == OUT_TRAILER);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tlast
  ));
  a_last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_tlast |-> m_tvalid);
  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used <= UW'(ROWS));
  a_trailer_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) ev_open |-> used < UW'(ROWS));
  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) is_start |-> !ev_open);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) free_row |-> used != '0);
  a_unread_in_used :
  assert property (@(posedge clk) disable iff (!rst_n) unread <= used);
`endif

endmodule
