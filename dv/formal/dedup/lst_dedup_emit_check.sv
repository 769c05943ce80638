// Emission timing of lst_dedup against its input stream, bound into lst_dedup in simulation.
module lst_dedup_emit_check
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT,
    parameter type item_t = lst_item_t,
    parameter int unsigned AGE_W = 16  // saturating cycle counts
) (
    input logic clk,
    input logic rst_n,

    input logic  in_valid,
    input item_t in,
    input logic  out_valid,
    input item_t out,
    input logic  ev_emitted
);

  localparam int unsigned N = CFG.cand_count;
  localparam int unsigned CW = $clog2(N + 1);
  localparam int unsigned BUFS = DEDUP_BUFFERS;
  localparam int unsigned PW = $clog2(BUFS);
  localparam int unsigned OWED_W = $clog2(BUFS + 1) + 1;

  typedef logic [AGE_W-1:0] age_t;

  function automatic logic [PW-1:0] next_slot(input logic [PW-1:0] s);
    return (s == PW'(BUFS - 1)) ? '0 : s + 1'b1;
  endfunction

  // The specification's trailer delay after the header, n candidates stored
  function automatic age_t tail_bound(input logic [CW-1:0] n);
    return CFG.dedup_en ? age_t'(2) * age_t'(n) + age_t'(5) : age_t'(n) + age_t'(3);
  endfunction

  // INPUT STREAM
  logic              engine;
  logic              in_start;
  logic              in_cand;
  logic              in_end;
  logic              open;  // first START in, an END still missing
  logic [       1:0] started;
  logic [       1:0] ended;
  logic [    CW-1:0] stored;  // candidates of the open event that found room
  logic [OWED_W-1:0] owed;  // events opened and not yet emitted
  logic [    PW-1:0] in_slot;
  logic              start_ok;
  logic              item_ok;

  assign engine   = in.cand.engine;
  assign in_start = in_valid && (in.kind == ITEM_START);
  assign in_cand  = in_valid && (in.kind == ITEM_CAND);
  assign in_end   = in_valid && (in.kind == ITEM_END);
  assign start_ok = open ? !started[engine] : (owed < OWED_W'(BUFS));
  assign item_ok  = open && started[engine] && !ended[engine];

  // EMISSION
  // Closed events wait in slots in input order, with their count and the
  // cycles since their later END came in.
  logic                    header;
  logic                    trailer;
  logic                    track;
  logic [BUFS-1:0]         closed;
  logic [BUFS-1:0][CW-1:0] count;
  age_t [BUFS-1:0]         close_age;
  logic [  PW-1:0]         em_slot;
  logic [  CW-1:0]         em_count;
  logic                    in_body;  // header out, trailer not yet
  age_t                    body_age;
  age_t                    since_trailer;
  logic                    head_due;
  age_t                    tail_due;

  assign header = out_valid && (out.kind == ITEM_START);
  assign trailer = out_valid && (out.kind == ITEM_END);
  assign track = out_valid && (out.kind == ITEM_CAND);
  assign em_count = count[em_slot];
  assign tail_due = tail_bound(em_count);

  // Header 4 cycles after the later END, or 2 after the last trailer
  assign head_due = closed[em_slot] && !in_body && (close_age[em_slot] >= age_t'(4))
      && (since_trailer >= age_t'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open          <= 1'b0;
      started       <= '0;
      ended         <= '0;
      stored        <= '0;
      owed          <= '0;
      in_slot       <= '0;
      closed        <= '0;
      count         <= '0;
      close_age     <= '0;
      em_slot       <= '0;
      in_body       <= 1'b0;
      body_age      <= '0;
      since_trailer <= '1;
    end else begin
      for (int s = 0; s < int'(BUFS); s++) begin
        if (closed[s] && (close_age[s] != '1)) close_age[s] <= close_age[s] + 1'b1;
      end

      // input side
      if (in_start) begin
        if (!open) begin
          open    <= 1'b1;
          started <= 2'b01 << engine;
          ended   <= '0;
          stored  <= '0;
        end else begin
          started[engine] <= 1'b1;
        end
      end
      if (in_cand && (stored < CW'(N))) stored <= stored + 1'b1;
      if (in_end) begin
        ended[engine] <= 1'b1;
        if (ended[!engine]) begin
          open               <= 1'b0;
          closed[in_slot]    <= 1'b1;
          count[in_slot]     <= stored;
          close_age[in_slot] <= age_t'(1);
          in_slot            <= next_slot(in_slot);
        end
      end
      owed <= owed + OWED_W'(in_start && !open) - OWED_W'(ev_emitted);

      // output side
      if (header) begin
        in_body  <= 1'b1;
        body_age <= age_t'(1);
      end else if (in_body && (body_age != '1)) begin
        body_age <= body_age + 1'b1;
      end
      if (trailer) begin
        in_body         <= 1'b0;
        closed[em_slot] <= 1'b0;
        em_slot         <= next_slot(em_slot);
        since_trailer   <= age_t'(1);
      end else if (since_trailer != '1) begin
        since_trailer <= since_trailer + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The stream the formal proof assumes
  a_item_kind :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_start || in_cand || in_end);
  a_start_framed :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> start_ok);
  a_item_framed :
  assert property (@(posedge clk) disable iff (!rst_n) in_cand || in_end |-> item_ok);

  // Timing of the header and the trailer
  a_header_due :
  assert property (@(posedge clk) disable iff (!rst_n) head_due |-> header);
  a_header_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) header |-> head_due);
  a_trailer_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) in_body && body_age >= tail_due |-> trailer);
  a_trailer_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) trailer |-> in_body && body_age == tail_due);
  a_trailer_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_body |-> body_age <= tail_due);
  a_track_in_event :
  assert property (@(posedge clk) disable iff (!rst_n) track |-> in_body);
  a_emitted_at_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) ev_emitted == trailer);
`endif

endmodule
