// Read responses of a layer search against the reads it issued.
module lst_project_search_check
  import lst_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic        rd_req_valid,
    input logic        rd_req_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Every read names bin K, so rd_k is not read
    input lst_rdreq_t  rd_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic        rd_rsp_valid,
    input logic        rd_rsp_ready,
    input lst_rdpair_t rd_rsp
);

  localparam int unsigned OPEN_MAX = 16;  // past the reads a search keeps in flight

  typedef struct packed {
    int unsigned bin;
    logic        pair;  // bin - 1 is read too
  } read_t;

  // READS IN FLIGHT
  // Responses must come in read order, so the read at the head of this
  // queue is the one that a response answers.
  read_t       open_mem [OPEN_MAX];
  int unsigned open_wr;
  int unsigned open_rd;
  logic        req_fire;
  logic        take;
  read_t       head;

  assign req_fire = rd_req_valid && rd_req_ready;
  assign take     = rd_rsp_valid && rd_rsp_ready;
  assign head     = open_mem[open_rd%OPEN_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_wr <= 0;
      open_rd <= 0;
    end else if (flush) begin
      open_wr <= 0;
      open_rd <= 0;
    end else begin
      if (req_fire) begin
        open_mem[open_wr%OPEN_MAX] <= '{bin: int'(rd_req.bin), pair: rd_req.rd_km1};
        open_wr <= open_wr + 1;
      end
      if (take && rd_rsp.last) open_rd <= open_rd + 1;
    end
  end

  // A hit belongs to the head read when its bin is K, or K-1 on a pair
  // read, and it comes from the bank of its bin's parity
  function automatic logic in_read(input int unsigned bin, input int unsigned bank);
    return ((bin == head.bin) || (head.pair && (bin + 1 == head.bin))) && (bin % 2 == bank);
  endfunction

  // CHECKS
  a_rsp_has_read :
  assert property (@(posedge clk) disable iff (!rst_n || flush) take |-> open_rd != open_wr);
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) open_wr - open_rd <= OPEN_MAX);

  for (genvar p = 0; p < 2; p++) begin : g_bank
    a_rsp_hit_in_read :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      take && rd_rsp.valid[p] |-> in_read(int'(rd_rsp.hit[p].bin), p));
  end

endmodule

// The search is always built with lst_rdreq_t reads and lst_rdpair_t
// responses, which slang cannot pass on through a bind as type parameters
bind lst_project_search lst_project_search_check u_search_check (.*);
