// Halting priority sequence encoder over the road vector.
module lst_pse
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic                              in_valid,
    output logic                              in_ready,
    input  lst_seedctx_t                      in_ctx,
    input  logic         [CFG.road_count-1:0] in_roads,

    output logic      out_valid,
    input  logic      out_ready,
    output lst_road_t out,

    output logic halt
);

  localparam int unsigned ROADS = CFG.road_count;
  localparam int unsigned GROUPS = 2 ** (($clog2(ROADS) + 1) / 2);
  localparam int unsigned GROUP_W = ROADS / GROUPS;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned BIT_IDX_W = $clog2(GROUP_W);

  if (ROADS != GROUPS * GROUP_W || ROADS > 2 ** ROAD_W || GROUP_W < 2) begin : g_bad_size
    $error("lst_pse: road count must be a power of two from 4 to 128");
  end

  typedef logic [GROUPS-1:0] group_mask_t;
  typedef logic [GROUP_W-1:0] group_bits_t;

  // Lowest set bit as a one-hot vector and as an index
  function automatic group_mask_t lowest_group(input group_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic group_bits_t lowest_bit(input group_bits_t bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [GROUP_IDX_W-1:0] group_index(input group_mask_t onehot);
    group_index = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (onehot[g]) group_index |= GROUP_IDX_W'(g);
    end
  endfunction

  function automatic logic [BIT_IDX_W-1:0] bit_index(input group_bits_t onehot);
    bit_index = '0;
    for (int b = 0; b < GROUP_W; b++) begin
      if (onehot[b]) bit_index |= BIT_IDX_W'(b);
    end
  endfunction

  // LOWEST GROUP OF THE VECTOR
  logic                           vector_valid;
  logic         [      ROADS-1:0] vector_roads;
  group_mask_t                    vector_groups;  // groups not yet handed on
  lst_seedctx_t                   vector_ctx;
  logic                           vector_fresh;  // no group handed on yet

  group_mask_t                    in_groups;
  group_mask_t                    pick_group;
  group_bits_t                    pick_bits;
  logic                           pick_single;  // the picked group is the vector's last

  // LOWEST ROAD OF THE GROUP
  logic                           group_valid;
  group_bits_t                    group_bits;
  logic         [GROUP_IDX_W-1:0] group_idx;
  lst_seedctx_t                   group_ctx;
  logic                           group_last;  // last group of its vector
  logic                           group_fresh;  // the vector's first road not yet sent

  group_bits_t                    pick_bit;
  logic                           bit_single;

  // HANDSHAKE
  logic                           out_load;
  logic                           send;
  logic                           group_done;
  logic                           group_load;
  logic                           hand;
  logic                           vector_done;

  assign out_load    = !out_valid || out_ready;
  assign send        = group_valid && out_load;
  assign group_done  = send && bit_single;
  assign group_load  = !group_valid || group_done;
  assign hand        = vector_valid && group_load;
  assign vector_done = hand && pick_single;
  assign in_ready    = !vector_valid || vector_done;

  // Every road after the first of a vector costs the input one cycle
  assign halt        = send && !group_fresh;

  // VECTOR STAGE
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      in_groups[g] = |in_roads[g*GROUP_W+:GROUP_W];
    end
    pick_group  = lowest_group(vector_groups);
    pick_single = (vector_groups & ~pick_group) == '0;
    pick_bits   = '0;
    for (int g = 0; g < GROUPS; g++) begin
      pick_bits |= vector_roads[g*GROUP_W+:GROUP_W] & {GROUP_W{pick_group[g]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_valid  <= 1'b0;
      vector_groups <= '0;
      vector_fresh  <= 1'b0;
    end else if (flush) begin
      vector_valid  <= 1'b0;
      vector_groups <= '0;
      vector_fresh  <= 1'b0;
    end else if (in_ready) begin
      vector_valid  <= in_valid && (in_roads != '0);
      vector_groups <= in_groups;
      vector_fresh  <= 1'b1;
    end else if (hand) begin
      vector_groups <= vector_groups & ~pick_group;
      vector_fresh  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      vector_roads <= in_roads;
      vector_ctx   <= in_ctx;
    end
  end

  // GROUP STAGE
  assign pick_bit   = lowest_bit(group_bits);
  assign bit_single = (group_bits & ~pick_bit) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_bits  <= '0;
      group_last  <= 1'b0;
      group_fresh <= 1'b0;
    end else if (flush) begin
      group_valid <= 1'b0;
      group_bits  <= '0;
      group_last  <= 1'b0;
      group_fresh <= 1'b0;
    end else if (group_load) begin
      group_valid <= hand;
      group_bits  <= pick_bits;
      group_last  <= pick_single;
      group_fresh <= vector_fresh;
    end else if (send) begin
      group_bits  <= group_bits & ~pick_bit;
      group_fresh <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hand) begin
      group_idx <= group_index(pick_group);
      group_ctx <= vector_ctx;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (flush) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out.ctx  <= group_ctx;
      out.road <= ROAD_W'({group_idx, bit_index(pick_bit)});
      out.last <= group_last && bit_single;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Vectors in flight, oldest first
  localparam int unsigned CHECK_DEPTH = 4;

  logic         [CHECK_DEPTH-1:0][ROADS-1:0] check_roads;
  lst_seedctx_t [CHECK_DEPTH-1:0]            check_ctx;
  logic         [            2:0]            check_count;
  logic         [      ROADS-1:0]            check_sent;
  logic         [     ROAD_W-1:0]            check_prev;
  logic         [     HALT_W-1:0]            check_halts;
  logic         [            1:0]            check_gap;
  logic                                      check_push;
  logic                                      check_pop;
  logic         [      ROADS-1:0]            out_bit;

  assign check_push = in_valid && in_ready && (in_roads != '0);
  assign check_pop  = out_valid && out_ready && out.last;
  assign out_bit    = ROADS'(1) << out.road;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_count <= '0;
      check_sent  <= '0;
      check_prev  <= '0;
      check_halts <= '0;
      check_gap   <= '0;
    end else if (flush) begin
      check_count <= '0;
      check_sent  <= '0;
      check_halts <= '0;
      check_gap   <= '0;
    end else begin
      check_count <= check_count + 3'(check_push) - 3'(check_pop);
      check_halts <= (check_pop ? '0 : check_halts) + HALT_W'(halt);
      check_gap   <= (check_count != '0 && !out_valid) ? check_gap + 1'b1 : '0;
      if (out_valid && out_ready) begin
        check_sent <= out.last ? '0 : check_sent | out_bit;
        check_prev <= out.road;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_pop) begin
      for (int i = 0; i < CHECK_DEPTH - 1; i++) begin
        check_roads[i] <= check_roads[i+1];
        check_ctx[i]   <= check_ctx[i+1];
      end
    end
    if (check_push) begin
      check_roads[check_count-3'(check_pop)] <= in_roads;
      check_ctx[check_count-3'(check_pop)]   <= in_ctx;
    end
  end

  // verilog_format: off
  a_no_empty_vector : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_roads != '0);
  a_out_stable : assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(out));
  a_in_flight : assert property (@(posedge clk) disable iff (!rst_n)
    check_count <= 3'(CHECK_DEPTH - 1));
  a_out_owned : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> check_count != '0);
  a_road_set : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (check_roads[0] & out_bit) != '0);
  a_road_once : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (check_sent & out_bit) == '0);
  a_ascending : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && check_sent != '0 |-> out.road > check_prev);
  a_last_complete : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out.last == ((check_sent | out_bit) == check_roads[0]));
  a_ctx : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out.ctx == check_ctx[0]);
  a_halt_count : assert property (@(posedge clk) disable iff (!rst_n)
    check_pop |-> 32'(check_halts) == $countones(check_roads[0]) - 1);
  a_progress : assert property (@(posedge clk) disable iff (!rst_n)
    check_gap < 2'd3);
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({out_valid, in_ready, halt}));
  // verilog_format: on
`endif

endmodule
