// Per-layer framing, tag check, binning and sector window.
module lst_ingest
  import lst_pkg::*;
#(
    parameter lst_cfg_t    CFG   = CFG_DEFAULT,
    parameter int unsigned LAYER = 0             // 0..5 for layers 1..6
) (
    input logic clk,
    input logic rst_n,

    // hit link
    input  logic        s_tvalid,
    output logic        s_tready,
    // Bits 61:36 of the hit word are reserved and ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [63:0] s_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        hdr_accept, // a header word is taken from the link this cycle

    // tables
    input  lst_ing_tab_t       tab_shadow,
    input  ver_t               tab_shadow_version,
    input  logic               tab_force,
    output ver_t               tab_version,
    input  ver_t         [1:0] buf_version,         // version of the event owning each buffer

    // header judged by the event sequencer in the same cycle
    output logic hdr_valid,
    output tag_t hdr_tag,
    output logic hdr_first,  // the layer has accepted no header since reset
    input  logic hdr_grant,

    // store fill
    output logic      fill_valid,
    output lst_fill_t fill,
    output logic      clear_valid,
    output logic      clear_buf,

    // event sequencer, trailer and malformed closes
    output logic         evt_valid,
    output lst_ing_evt_t evt,

    // counters
    output logic window_drop,
    output logic frame_drop
);

  localparam int unsigned TAG_JUMP = 4;  // largest forward step of an accepted header
  localparam cnt_t HIT_LIMIT = cnt_t'(CFG.hit_count);
  localparam int unsigned BIN_LIMIT = CFG.bin_count;

  if (LAYER >= LAYERS) begin : g_layer_check
    $error("lst_ingest: LAYER %0d out of range", LAYER);
  end

  // INPUT REGISTER
  logic      word_valid;
  lst_word_e word_type;
  tag_t      tag;
  phi_t      phi;
  z_t        z;
  logic      tag_pass;  // tag check of the word, if it is a header
  logic      close_word;  // the word closes the layer's open event
  logic      close_right;  // and is a trailer of the open tag

  // The synchronized reset is the ready, so the link is taken in the first
  // cycle after reset and never while the framing state is held in reset.
  assign s_tready = rst_n;

  // LINK WORD
  lst_word_e in_type;

  assign in_type    = lst_word_e'(s_tdata[IN_TYPE_LSB+:2]);
  assign hdr_accept = s_tvalid && s_tready && (in_type == WORD_HEADER);

  // FRAMING STATE
  logic event_open;
  tag_t open_tag;
  cnt_t hit_total;
  logic truncated;
  logic seen_header;  // a header was accepted since reset
  tag_t last_tag;
  logic reject_valid;  // the latest header was rejected
  tag_t reject_tag;

  // TAG CHECK
  // The check is made as the word is registered, against the state that
  // the word now being judged leaves behind, so the judging cycle starts
  // from a flop.
  tag_t in_tag;
  logic is_header;
  logic accept;
  tag_t reject_next;
  logic jump_from_last;
  logic pass_kept;  // the judged word leaves the tag state as it is
  logic pass_accepted;
  logic pass_rejected;

  function automatic logic within_jump(tag_t later, tag_t earlier);
    tag_t step;
    step        = later - earlier;
    within_jump = (step != '0) && (step <= tag_t'(TAG_JUMP));
  endfunction

  assign reject_next = reject_tag + 1'b1;
  assign in_tag = s_tdata[IN_TAG_LSB+:TAG_W];
  assign is_header = word_valid && (word_type == WORD_HEADER);
  assign jump_from_last = within_jump(in_tag, last_tag);
  // Only the first header a layer receives after reset passes freely. Until
  // the layer accepts one, a later header passes only by resynchronization.
  assign pass_kept = (seen_header ? jump_from_last : !reject_valid) ||
      (reject_valid && (in_tag == reject_next));
  assign pass_accepted = within_jump(in_tag, tag);
  assign pass_rejected = (seen_header && jump_from_last) || (in_tag == tag_t'(tag + 1'b1));

  // CLOSE CHECK
  // Made like the tag check, so that a close leaves from flops in the cycle
  // in which the sequencer judges a header of the same port cycle. A judged
  // header leaves the event open under its own tag only if it is accepted,
  // and any other judged word leaves it open unless that word closes it.
  logic open_kept;
  logic close_kept;
  logic close_accepted;

  assign open_kept      = event_open && !evt_valid;
  assign close_kept     = open_kept && ((in_type != WORD_HIT) || (in_tag != open_tag));
  assign close_accepted = (in_type != WORD_HIT) || (in_tag != tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid  <= 1'b0;
      word_type   <= WORD_HIT;
      tag         <= '0;
      phi         <= '0;
      z           <= '0;
      tag_pass    <= 1'b0;
      close_word  <= 1'b0;
      close_right <= 1'b0;
    end else begin
      word_valid <= s_tvalid;
      if (s_tvalid) begin
        word_type <= in_type;
        tag       <= in_tag;
        phi       <= s_tdata[IN_PHI_LSB+:PHI_W];
        z         <= s_tdata[IN_Z_LSB+:Z_W];
        if (!is_header) begin
          tag_pass    <= pass_kept;
          close_word  <= close_kept;
          close_right <= (in_type == WORD_TRAILER) && (in_tag == open_tag);
        end else if (accept) begin
          tag_pass    <= pass_accepted;
          close_word  <= close_accepted;
          close_right <= (in_type == WORD_TRAILER) && (in_tag == tag);
        end else begin
          tag_pass    <= pass_rejected;
          close_word  <= 1'b0;
          close_right <= 1'b0;
        end
      end
    end
  end

  assign hdr_valid = is_header && tag_pass;
  assign hdr_tag = tag;
  assign hdr_first = !seen_header;
  assign accept = hdr_valid && hdr_grant;

  // CLOSE
  assign evt_valid = word_valid && close_word;
  assign evt = '{
          kind: close_right ? ING_CLOSE : ING_ABORT,
          tag: open_tag,
          hits: hit_total,
          truncated: truncated
      };

  // BINNING
  lst_ing_tab_t           tab;
  logic         [PHI_W:0] phi_offset;
  phi_t                   scaled;
  logic                   in_window;

  assign phi_offset = {1'b0, phi} - {1'b0, tab.phi_low};
  assign scaled     = phi_offset[PHI_W-1:0] >> tab.shift;
  assign in_window  = !phi_offset[PHI_W] && (phi <= tab.phi_high) && (scaled < phi_t'(BIN_LIMIT));

  // ACTIVE TABLE
  lst_tab_reg #(
      .T(lst_ing_tab_t)
  ) u_tab (
      .clk           (clk),
      .rst_n         (rst_n),
      .shadow        (tab_shadow),
      .shadow_version(tab_shadow_version),
      .boundary      (accept),
      .event_version (buf_version[tag[0]]),
      .force_load    (tab_force),
      .active        (tab),
      .version       (tab_version)
  );

  // WORD HANDLING
  logic event_open_d;
  tag_t open_tag_d;
  cnt_t hit_total_d;
  logic truncated_d;
  logic seen_header_d;
  tag_t last_tag_d;
  logic reject_valid_d;
  tag_t reject_tag_d;
  logic fill_d;
  logic clear_d;
  logic window_drop_d;
  logic frame_drop_d;

  always_comb begin
    event_open_d   = event_open;
    open_tag_d     = open_tag;
    hit_total_d    = hit_total;
    truncated_d    = truncated;
    seen_header_d  = seen_header;
    last_tag_d     = last_tag;
    reject_valid_d = reject_valid;
    reject_tag_d   = reject_tag;
    fill_d         = 1'b0;
    clear_d        = 1'b0;
    window_drop_d  = 1'b0;
    frame_drop_d   = 1'b0;

    if (word_valid) begin
      unique case (word_type)
        WORD_HEADER: begin
          event_open_d = 1'b0;
          if (accept) begin
            event_open_d   = 1'b1;
            open_tag_d     = tag;
            hit_total_d    = '0;
            truncated_d    = 1'b0;
            seen_header_d  = 1'b1;
            last_tag_d     = tag;
            reject_valid_d = 1'b0;
            clear_d        = 1'b1;
          end else begin
            reject_valid_d = 1'b1;
            reject_tag_d   = tag;
            frame_drop_d   = 1'b1;
          end
        end

        WORD_HIT: begin
          if (!event_open) begin
            frame_drop_d = 1'b1;
          end else if (tag != open_tag) begin
            event_open_d = 1'b0;
          end else if (!in_window) begin
            window_drop_d = 1'b1;
          end else if (hit_total == HIT_LIMIT) begin
            truncated_d = 1'b1;
          end else begin
            fill_d      = 1'b1;
            hit_total_d = hit_total + 1'b1;
          end
        end

        WORD_TRAILER: begin
          if (!event_open) begin
            frame_drop_d = 1'b1;
          end else begin
            event_open_d = 1'b0;
          end
        end

        default: begin
          if (event_open) begin
            event_open_d = 1'b0;
          end else begin
            frame_drop_d = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_open   <= 1'b0;
      open_tag     <= '0;
      hit_total    <= '0;
      truncated    <= 1'b0;
      seen_header  <= 1'b0;
      last_tag     <= '0;
      reject_valid <= 1'b0;
      reject_tag   <= '0;
    end else begin
      event_open   <= event_open_d;
      open_tag     <= open_tag_d;
      hit_total    <= hit_total_d;
      truncated    <= truncated_d;
      seen_header  <= seen_header_d;
      last_tag     <= last_tag_d;
      reject_valid <= reject_valid_d;
      reject_tag   <= reject_tag_d;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid  <= 1'b0;
      fill        <= '0;
      clear_valid <= 1'b0;
      clear_buf   <= 1'b0;
      window_drop <= 1'b0;
      frame_drop  <= 1'b0;
    end else begin
      fill_valid  <= fill_d;
      clear_valid <= clear_d;
      window_drop <= window_drop_d;
      frame_drop  <= frame_drop_d;
      if (fill_d) begin
        fill <= '{
            buf_sel: open_tag[0],
            bin: bin_t'(scaled),
            id: hit_id_t'(hit_total),
            phi: phi,
            z: z
        };
      end
      if (clear_d) clear_buf <= tag[0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_grant |-> hdr_valid);
  a_hit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) hit_total <= HIT_LIMIT);
  // Bin and id are checked before they are cut to their field widths,
  // which hold every legal value at full size
  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_d |-> (32'(scaled) < BIN_LIMIT) && (hit_total < HIT_LIMIT));

  // The hits of an event go to its header's buffer with ids 0, 1, 2 and on,
  // and only between the header's clear and the event's close
  logic    fill_open;
  logic    fill_buf;
  hit_id_t fill_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open <= 1'b0;
      fill_buf  <= 1'b0;
      fill_next <= '0;
    end else begin
      if (evt_valid) fill_open <= 1'b0;
      if (clear_valid) begin
        fill_open <= 1'b1;
        fill_buf  <= clear_buf;
        fill_next <= '0;
      end
      if (fill_valid) fill_next <= fill_next + 1'b1;
    end
  end

  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> fill_open && !clear_valid && (fill.buf_sel == fill_buf) && (fill.id == fill_next));
  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fill_valid, clear_valid, window_drop, frame_drop}
  ));
  a_no_open_evt :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt.kind != ING_OPEN);
  // The tag check and the close made as the word was registered are the
  // ones that the framing state gives for it now
  logic tag_free;

  assign tag_free = seen_header ? within_jump(tag, last_tag) : !reject_valid;

  a_tag_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid == (is_header && (tag_free || (reject_valid && (tag == reject_next)))));
  a_close_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid == (word_valid && event_open && ((word_type != WORD_HIT) || (tag != open_tag))));
  a_close_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid |-> (evt.kind == ING_CLOSE) == ((word_type == WORD_TRAILER) && (tag == open_tag)));
  a_close_leaves_closed :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !accept |=> !event_open);
  a_header_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_accept |=> word_valid && (word_type == WORD_HEADER));
  a_clear_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> $past(accept));
`endif

endmodule
