// Double-buffered binned hit store of one layer.
module lst_store
  import lst_pkg::*;
#(
    parameter lst_cfg_t    CFG       = CFG_DEFAULT,
    parameter bit          SEED_LIST = 1'b0,
    parameter int unsigned READERS   = 2,            // bin readers
    parameter type         req_t     = lst_rdreq_t,
    parameter type         rsp_t     = lst_rdrsp_t
) (
    input logic clk,
    input logic rst_n,

    // fill side
    input logic      fill_valid,
    input lst_fill_t fill,
    input logic      clear_valid,
    input logic      clear_buf,

    // processing buffer
    input  logic                     proc_valid,
    input  logic                     proc_buf,
    input  logic                     rd_flush,
    output logic [CFG.bin_count-1:0] bitmap,
    output cnt_t                     count,

    // bin readers
    input  logic [READERS-1:0] rd_req_valid,
    output logic [READERS-1:0] rd_req_ready,
    input  req_t [READERS-1:0] rd_req,
    output logic [READERS-1:0] rd_rsp_valid,
    input  logic [READERS-1:0] rd_rsp_ready,
    output rsp_t [READERS-1:0] rd_rsp,

    // seed list, one cycle read latency
    input  logic     seed_rd_en,
    input  hit_id_t  seed_rd_idx,
    output lst_hit_t seed_rd_hit
);

  localparam int unsigned BINS = CFG.bin_count;
  localparam int unsigned HITS = CFG.hit_count;
  localparam int unsigned BW = $clog2(BINS);
  localparam int unsigned IW = $clog2(HITS);
  localparam int unsigned BANK_BINS = BINS / 2;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned SPARE_W = WORD_W - ID_W - $bits(lst_hit_t);
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned SEG_DEPTH = 4;  // covers the four-cycle request to response latency
  localparam int unsigned CHAIN_DEPTH = 2;
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned REQ_CW = $clog2(REQ_DEPTH + 1);
  localparam int unsigned SEG_CW = $clog2(SEG_DEPTH + 1);
  localparam int unsigned CHAIN_CW = $clog2(CHAIN_DEPTH + 1);
  localparam int unsigned DATA_CW = $clog2(DATA_DEPTH + 1);

  typedef logic [IW-1:0] index_t;  // hit address inside a bank
  typedef logic [BW-1:0] bin_index_t;
  typedef logic [BW-2:0] row_t;  // bin inside its parity bank

  typedef struct packed {
    logic [SPARE_W-1:0] spare;
    hit_id_t            next;
    lst_hit_t           hit;
  } word_t;

  // one bin of one request, as seen by its bank
  typedef struct packed {
    index_t head;
    index_t remain;  // hits after the head
  } chain_t;

  // bin order of one request, as seen by the response merge
  typedef struct packed {
    logic first_bank;
    logic two_bins;
  } segment_t;

  typedef struct packed {
    lst_hit_t hit;
    logic     chain_last;
  } data_t;

  // FILL DECODE
  bin_index_t fill_bin;
  logic fill_bank;
  row_t fill_row;
  index_t fill_id;
  logic [1:0] clear_now;
  logic [1:0] fill_now;
  logic fill_first;  // first hit of its bin since the clear
  index_t fill_head;
  index_t fill_remain;
  word_t fill_word;

  logic [1:0][BINS-1:0] bitmap_q;
  cnt_t [1:0] hits_q;

  // per buffer, parity bank and row
  index_t head_q[2][2][BANK_BINS];
  index_t remain_tab[2][2][BANK_BINS];  // count-1

  assign fill_bin  = bin_index_t'(fill.bin);
  assign fill_bank = fill_bin[0];
  assign fill_row  = fill_bin[BW-1:1];
  assign fill_id   = index_t'(fill.id);

  for (genvar b = 0; b < 2; b++) begin : g_role
    assign clear_now[b] = clear_valid && (clear_buf == 1'(b));
    assign fill_now[b]  = fill_valid && (fill.buf_sel == 1'(b));
  end

  assign fill_first  = clear_now[fill.buf_sel] || !bitmap_q[fill.buf_sel][fill_bin];
  assign fill_head   = head_q[fill.buf_sel][fill_bank][fill_row];
  assign fill_remain = remain_tab[fill.buf_sel][fill_bank][fill_row];

  always_comb begin
    fill_word         = '0;
    fill_word.next    = hit_id_t'(fill_head);
    fill_word.hit.id  = fill.id;
    fill_word.hit.bin = fill.bin;
    fill_word.hit.phi = fill.phi;
    fill_word.hit.z   = fill.z;
  end

  // BITMAPS AND HIT COUNTS
  // A clear and a fill of one buffer in one cycle keep the new hit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_q <= '0;
      hits_q   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (clear_now[b]) begin
          bitmap_q[b] <= '0;
        end
        if (fill_now[b]) begin
          bitmap_q[b][fill_bin] <= 1'b1;
        end
        hits_q[b] <= (clear_now[b] ? '0 : hits_q[b]) + cnt_t'(fill_now[b]);
      end
    end
  end

  // Head and count-1 mean something only where the bitmap bit is set, so
  // they are left without reset and a clear never touches them.
  always_ff @(posedge clk) begin
    if (fill_valid) begin
      head_q[fill.buf_sel][fill_bank][fill_row]     <= fill_id;
      remain_tab[fill.buf_sel][fill_bank][fill_row] <= fill_first ? '0 : fill_remain + 1'b1;
    end
  end

  assign bitmap = bitmap_q[proc_buf];
  assign count  = hits_q[proc_buf];

  // READ SIDE SIGNALS
  logic [1:0] read_en;  // per bank
  index_t [1:0] read_addr;
  logic [1:0] read_last;
  logic [1:0] read_valid_q;  // a word of the processing buffer is on the RAM output
  logic [1:0] read_owner_q;
  logic [1:0] read_last_q;
  logic [1:0] read_buf_q;
  word_t [1:0] read_word;
  word_t [1:0][1:0] bank_rdata;  // per buffer and bank

  logic [1:0][READERS-1:0] bank_req;
  logic [1:0][READERS-1:0] bank_grant;

  logic [READERS-1:0][1:0] chain_valid;
  logic [READERS-1:0][1:0] chain_ready;
  logic [READERS-1:0][1:0] chain_push;
  logic [READERS-1:0][1:0] chain_pop;
  chain_t [READERS-1:0][1:0] chain_in;
  chain_t [READERS-1:0][1:0] chain_out;
  index_t [READERS-1:0][1:0] cur_addr;
  index_t [READERS-1:0][1:0] cur_remain;
  logic [READERS-1:0][1:0] fresh;  // this reader's word is on the RAM output

  logic [READERS-1:0][1:0] data_valid;
  logic [READERS-1:0][1:0] data_pop;
  data_t [READERS-1:0][1:0] data_out;

  // HIT BANKS
  // The fill writes one buffer while the readers use the other, so each
  // one-port RAM has a single role at a time.
  for (genvar b = 0; b < 2; b++) begin : g_buf
    for (genvar p = 0; p < 2; p++) begin : g_bank
      logic   ram_write;
      logic   ram_read;
      index_t ram_addr;

      assign ram_write = fill_now[b] && (fill_bank == 1'(p));
      assign ram_read  = read_en[p] && (proc_buf == 1'(b));
      assign ram_addr  = ram_write ? fill_id : read_addr[p];

      lst_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(HITS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_write || ram_read),
          .we   (ram_write),
          .addr (ram_addr),
          .wdata(fill_word),
          .rdata(bank_rdata[b][p])
      );
    end
  end

  // BANK ARBITRATION AND CHAIN READS
  // The next pointer goes from the RAM output through the buffer, pointer
  // and grant muxes straight back to the RAM address, so a bank follows a
  // chain at one hit per cycle.
  for (genvar p = 0; p < 2; p++) begin : g_port
    lst_rr_arb #(
        .N(READERS)
    ) u_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (bank_req[p]),
        .take (1'b1),
        .grant(bank_grant[p])
    );

    assign read_en[p]   = |bank_grant[p];
    assign read_addr[p] = bank_grant[p][1] ? cur_addr[1][p] : cur_addr[0][p];
    assign read_last[p] = bank_grant[p][1] ? (cur_remain[1][p] == '0) : (cur_remain[0][p] == '0);
    assign read_word[p] = read_buf_q[p] ? bank_rdata[1][p] : bank_rdata[0][p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_q[p] <= 1'b0;
        read_owner_q[p] <= 1'b0;
        read_last_q[p]  <= 1'b0;
        read_buf_q[p]   <= 1'b0;
      end else begin
        read_valid_q[p] <= read_en[p] && !rd_flush;
        if (read_en[p]) begin
          read_owner_q[p] <= bank_grant[p][1];
          read_last_q[p]  <= read_last[p];
          read_buf_q[p]   <= proc_buf;
        end
      end
    end
  end

  // READERS
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    req_t                    req_out;
    logic                    req_valid;
    logic                    req_pop;
    // fill levels of the request and segment queues are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic       [REQ_CW-1:0] req_count;
    logic       [SEG_CW-1:0] seg_count;
    /* verilator lint_on UNUSEDSIGNAL */
    bin_index_t              bin_k;
    bin_index_t              bin_km1;
    logic       [       1:0] need;  // per bank
    logic                    dispatch;

    segment_t                seg_in;
    segment_t                seg_out;
    logic                    seg_ready;
    logic                    seg_valid;
    logic                    seg_push;
    logic                    seg_pop;

    logic                    phase_q;  // 1 while the second bin of a request drains
    logic                    out_bank;
    data_t                   out_data;
    logic                    out_take;

    // REQUEST QUEUE
    // A request accepted in a flush cycle is dropped with the rest.
    lst_fifo #(
        .T    (req_t),
        .DEPTH(REQ_DEPTH)
    ) u_req_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (rd_flush),
        .in_valid (rd_req_valid[r]),
        .in_ready (rd_req_ready[r]),
        .in_data  (rd_req[r]),
        .out_valid(req_valid),
        .out_ready(req_pop),
        .out_data (req_out),
        .count    (req_count)
    );

    // DISPATCH
    // Bins K and K-1 always fall in different banks.
    assign bin_k   = bin_index_t'(req_out.bin);
    assign bin_km1 = bin_k - 1'b1;

    for (genvar p = 0; p < 2; p++) begin : g_need
      row_t row;

      assign need[p] = (req_out.rd_k && (bin_k[0] == 1'(p)))
                    || (req_out.rd_km1 && (bin_km1[0] == 1'(p)));
      assign row = (bin_k[0] == 1'(p)) ? bin_k[BW-1:1] : bin_km1[BW-1:1];

      assign chain_in[r][p].head = head_q[proc_buf][p][row];
      assign chain_in[r][p].remain = remain_tab[proc_buf][p][row];
      assign chain_push[r][p] = dispatch && need[p];
    end

    assign dispatch = req_valid && seg_ready
                   && (!need[0] || chain_ready[r][0])
                   && (!need[1] || chain_ready[r][1]);
    assign req_pop = dispatch;

    assign seg_in.first_bank = req_out.rd_km1 ? bin_km1[0] : bin_k[0];
    assign seg_in.two_bins = req_out.rd_k && req_out.rd_km1;
    assign seg_push = dispatch && (need != '0);

    lst_fifo #(
        .T    (segment_t),
        .DEPTH(SEG_DEPTH)
    ) u_seg_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (rd_flush),
        .in_valid (seg_push),
        .in_ready (seg_ready),
        .in_data  (seg_in),
        .out_valid(seg_valid),
        .out_ready(seg_pop),
        .out_data (seg_out),
        .count    (seg_count)
    );

    // CHAINS PER BANK
    for (genvar p = 0; p < 2; p++) begin : g_chain
      logic                  started_q;
      index_t                pointer_q;
      index_t                remain_q;
      /* verilator lint_off UNUSEDSIGNAL */
      logic   [CHAIN_CW-1:0] chain_count;  // not needed
      /* verilator lint_on UNUSEDSIGNAL */
      logic                  data_room;
      logic   [ DATA_CW-1:0] data_count;
      logic   [   DATA_CW:0] data_used;
      data_t                 data_in;

      lst_fifo #(
          .T    (chain_t),
          .DEPTH(CHAIN_DEPTH)
      ) u_chain_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (rd_flush),
          .in_valid (chain_push[r][p]),
          .in_ready (chain_ready[r][p]),
          .in_data  (chain_in[r][p]),
          .out_valid(chain_valid[r][p]),
          .out_ready(chain_pop[r][p]),
          .out_data (chain_out[r][p]),
          .count    (chain_count)
      );

      assign fresh[r][p]      = read_valid_q[p] && (read_owner_q[p] == 1'(r));
      assign cur_remain[r][p] = started_q ? remain_q : chain_out[r][p].remain;

      always_comb begin
        if (!started_q) begin
          cur_addr[r][p] = chain_out[r][p].head;
        end else if (fresh[r][p]) begin
          cur_addr[r][p] = index_t'(read_word[p].next);
        end else begin
          cur_addr[r][p] = pointer_q;
        end
      end

      // Credit counts the word on the RAM output, so the grant never
      // depends on the consumer's ready in the same cycle.
      assign data_used       = (DATA_CW + 1)'(data_count) + (DATA_CW + 1)'(fresh[r][p]);
      assign bank_req[p][r]  = chain_valid[r][p] && (data_used < (DATA_CW + 1)'(DATA_DEPTH));
      assign chain_pop[r][p] = bank_grant[p][r] && (cur_remain[r][p] == '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          started_q <= 1'b0;
          pointer_q <= '0;
          remain_q  <= '0;
        end else if (rd_flush) begin
          started_q <= 1'b0;
        end else begin
          if (fresh[r][p]) begin
            pointer_q <= index_t'(read_word[p].next);
          end
          if (bank_grant[p][r]) begin
            started_q <= (cur_remain[r][p] != '0);
            remain_q  <= cur_remain[r][p] - 1'b1;
          end
        end
      end

      assign data_in.hit        = read_word[p].hit;
      assign data_in.chain_last = read_last_q[p];

      lst_fifo #(
          .T    (data_t),
          .DEPTH(DATA_DEPTH)
      ) u_data_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (rd_flush),
          .in_valid (fresh[r][p]),
          .in_ready (data_room),
          .in_data  (data_in),
          .out_valid(data_valid[r][p]),
          .out_ready(data_pop[r][p]),
          .out_data (data_out[r][p]),
          .count    (data_count)
      );

      assign data_pop[r][p] = out_take && (out_bank == 1'(p));
    end

    // RESPONSE MERGE
    // Bin K-1 drains before bin K. A request's first hit leaves four
    // cycles after the request is accepted.
    assign out_bank        = seg_out.first_bank ^ phase_q;
    assign out_data        = data_out[r][out_bank];

    assign rd_rsp_valid[r] = seg_valid && data_valid[r][out_bank];
    assign rd_rsp[r].hit   = out_data.hit;
    assign rd_rsp[r].last  = out_data.chain_last && (phase_q || !seg_out.two_bins);

    assign out_take        = rd_rsp_valid[r] && rd_rsp_ready[r];
    assign seg_pop         = out_take && rd_rsp[r].last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q <= 1'b0;
      end else if (rd_flush) begin
        phase_q <= 1'b0;
      end else if (out_take && out_data.chain_last) begin
        phase_q <= !rd_rsp[r].last;
      end
    end
  end

  // SEED LIST
  if (SEED_LIST) begin : g_seed
    word_t [1:0] seed_rdata;
    logic        seed_buf_q;

    for (genvar b = 0; b < 2; b++) begin : g_buf
      logic   ram_write;
      logic   ram_read;
      index_t ram_addr;

      assign ram_write = fill_now[b];
      assign ram_read  = seed_rd_en && (proc_buf == 1'(b));
      assign ram_addr  = ram_write ? fill_id : index_t'(seed_rd_idx);

      lst_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(HITS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_write || ram_read),
          .we   (ram_write),
          .addr (ram_addr),
          .wdata(fill_word),
          .rdata(seed_rdata[b])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seed_buf_q <= 1'b0;
      end else if (seed_rd_en) begin
        seed_buf_q <= proc_buf;
      end
    end

    assign seed_rd_hit = seed_rdata[seed_buf_q].hit;
  end else begin : g_no_seed
    // the seed-list port is left open on layers without a seed loop
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_seed;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_seed = ^{seed_rd_en, seed_rd_idx};
    assign seed_rd_hit = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [READERS-1:0][7:0] outstanding_q;  // accepted requests without their last hit

  for (genvar r = 0; r < READERS; r++) begin : g_check
    logic named;
    logic req_take;
    logic rsp_done;

    assign named    = rd_req[r].rd_k || rd_req[r].rd_km1;
    assign req_take = rd_req_valid[r] && rd_req_ready[r] && !rd_flush;
    assign rsp_done = rd_rsp_valid[r] && rd_rsp_ready[r] && rd_rsp[r].last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q[r] <= '0;
      end else if (rd_flush) begin
        outstanding_q[r] <= '0;
      end else begin
        outstanding_q[r] <= outstanding_q[r] + 8'(req_take && named) - 8'(rsp_done);
      end
    end

    // verilog_format: off
    a_req_named : assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[r] |-> named && (32'(rd_req[r].bin) < BINS));
    a_req_k_set : assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[r] && rd_req[r].rd_k |-> bitmap[bin_index_t'(rd_req[r].bin)]);
    a_req_km1_set : assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[r] && rd_req[r].rd_km1 |->
        (rd_req[r].bin != '0) && bitmap[bin_index_t'(rd_req[r].bin) - 1'b1]);
    // A cut drops proc_valid in its flush cycle, where the request is discarded
    a_req_in_proc : assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[r] && !rd_flush |-> proc_valid);
    a_req_stable : assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[r] && !rd_req_ready[r] && !rd_flush |=>
        rd_flush || (rd_req_valid[r] && $stable(rd_req[r])));
    a_rsp_stable : assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid[r] && !rd_rsp_ready[r] && !rd_flush |=>
        rd_flush || (rd_rsp_valid[r] && $stable(rd_rsp[r])));
    a_rsp_in_flight : assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid[r] |-> outstanding_q[r] != '0);
    a_flush_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      rd_flush |=> !rd_rsp_valid[r]);
    a_proc_buf_held : assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q[r] != '0 |-> $stable(proc_buf));
    // verilog_format: on

    for (genvar p = 0; p < 2; p++) begin : g_bank
      a_data_room :
      assert property (@(posedge clk) disable iff (!rst_n)
        fresh[r][p] |-> g_reader[r].g_chain[p].data_room);
    end
  end

  // verilog_format: off
  for (genvar p = 0; p < 2; p++) begin : g_check_bank
    a_one_grant : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(bank_grant[p]));
    a_read_not_filled : assert property (@(posedge clk) disable iff (!rst_n)
      read_en[p] && fill_valid |-> fill.buf_sel != proc_buf);
  end

  a_fill_proc_excl : assert property (@(posedge clk) disable iff (!rst_n)
    !(fill_valid && proc_valid && (fill.buf_sel == proc_buf)));
  a_fill_bin : assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> 32'(fill.bin) < BINS);
  a_fill_id : assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> (32'(fill.id) < HITS)
      && (CNT_W'(fill.id) == (clear_now[fill.buf_sel] ? '0 : hits_q[fill.buf_sel])));

  if (SEED_LIST) begin : g_check_seed
    a_seed_not_filled : assert property (@(posedge clk) disable iff (!rst_n)
      seed_rd_en && fill_valid |-> fill.buf_sel != proc_buf);
    a_seed_index : assert property (@(posedge clk) disable iff (!rst_n)
      seed_rd_en |-> 32'(seed_rd_idx) < HITS);
  end
  // verilog_format: on
`endif

endmodule
