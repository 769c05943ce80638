// Double-buffered binned hit store of one layer.
module lst_store
  import lst_pkg::*;
#(
    parameter lst_cfg_t    CFG          = CFG_DEFAULT,
    parameter bit          SEED_LIST    = 1'b0,
    parameter int unsigned READERS      = 2,            // bin readers
    parameter int unsigned COPIES       = 1,            // read copies of every bank
    parameter int unsigned LANE_READERS = 0,            // leading readers that are expand lanes
    parameter type         req_t        = lst_rdreq_t,
    parameter type         rsp_t        = lst_rdpair_t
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
  typedef logic [IW-1:0] index_t;  // hit address inside a bank
  typedef logic [BW-1:0] bin_index_t;
  typedef logic [BW-2:0] row_t;  // bin inside its parity bank

  // Head and count-1 of a bank's bins sit in one 1R1W RAM per buffer. At the
  // macro's depth of 128 rows a row carries the bins that do not fit, and its
  // width is padded to the macro's so that the wrapper places the macro.
  localparam int unsigned ENTRY_W = 2 * IW;
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned PER_ROW = (BANK_BINS > MACRO_ROWS) ? BANK_BINS / MACRO_ROWS : 1;
  localparam int unsigned SLOT_SHIFT = $clog2(PER_ROW);
  localparam int unsigned SLOT_W = (PER_ROW > 1) ? SLOT_SHIFT : 1;
  localparam int unsigned TAB_ROWS = BANK_BINS / PER_ROW;
  localparam int unsigned TAB_AW = $clog2(TAB_ROWS);
  localparam int unsigned TAB_USED = PER_ROW * ENTRY_W;
  localparam int unsigned TAB_W =
      ((TAB_ROWS == MACRO_ROWS) && (TAB_USED <= WORD_W)) ? WORD_W : TAB_USED;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TAB_AW-1:0] tab_addr_t;

  typedef struct packed {
    index_t head;
    index_t remain;  // count-1
  } entry_t;

  typedef logic [TAB_W-1:0] tab_word_t;

  function automatic tab_addr_t tab_addr(input row_t row);
    return tab_addr_t'(row >> SLOT_SHIFT);
  endfunction

  function automatic slot_t tab_slot(input row_t row);
    return slot_t'(row & row_t'(PER_ROW - 1));
  endfunction

  function automatic entry_t tab_entry(input tab_word_t word, input slot_t slot);
    entry_t entry;
    entry = entry_t'(word[ENTRY_W-1:0]);
    for (int s = 1; s < int'(PER_ROW); s++) begin
      if (slot == slot_t'(s)) entry = entry_t'(word[s*ENTRY_W+:ENTRY_W]);
    end
    return entry;
  endfunction

  // READER PLACEMENT
  function automatic int unsigned copy_size(input int unsigned copy);
    int unsigned size = 0;
    for (int unsigned r = 0; r < READERS; r++) begin
      if (reader_copy(COPIES, LANE_READERS, r) == copy) size++;
    end
    return size;
  endfunction

  // reader in the given place among the readers of a copy
  function automatic int unsigned copy_member(input int unsigned copy, input int unsigned place);
    int unsigned member = 0;
    int unsigned seen = 0;
    for (int unsigned r = 0; r < READERS; r++) begin
      if (reader_copy(COPIES, LANE_READERS, r) == copy) begin
        if (seen == place) member = r;
        seen++;
      end
    end
    return member;
  endfunction

  typedef struct packed {
    logic [SPARE_W-1:0] spare;
    hit_id_t            next;
    lst_hit_t           hit;
  } word_t;

  // FILL DECODE
  bin_index_t fill_bin;
  logic fill_bank;
  row_t fill_row;
  logic [1:0] clear_now;
  logic [1:0] fill_now;
  logic fill_first;  // first hit of its bin since the clear

  logic [1:0][BINS-1:0] bitmap_q;
  cnt_t [1:0] hits_q;

  assign fill_bin  = bin_index_t'(fill.bin);
  assign fill_bank = fill_bin[0];
  assign fill_row  = fill_bin[BW-1:1];

  for (genvar b = 0; b < 2; b++) begin : g_role
    assign clear_now[b] = clear_valid && (clear_buf == 1'(b));
    assign fill_now[b]  = fill_valid && (fill.buf_sel == 1'(b));
  end

  assign fill_first = clear_now[fill.buf_sel] || !bitmap_q[fill.buf_sel][fill_bin];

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

  assign bitmap = bitmap_q[proc_buf];
  assign count  = hits_q[proc_buf];

  // FILL WRITE STAGE
  // A fill reads its bin's table row in its own cycle and writes the row and
  // the hit word in the next. A row written in the cycle of the read is taken
  // from the last write instead, because the RAM still returns the old row.
  logic                              stage_valid_q;
  lst_fill_t                         stage_q;
  logic                              stage_first_q;
  bin_index_t                        stage_bin;
  logic                              stage_bank;
  row_t                              stage_row;
  tab_addr_t                         stage_addr;
  logic                              write_valid_q;
  logic                              write_buf_q;
  logic                              write_bank_q;
  tab_addr_t                         write_addr_q;
  tab_word_t                         write_row_q;
  logic                              stage_forward;
  tab_word_t                         stage_old_row;
  entry_t                            stage_old;
  entry_t                            stage_new;
  tab_word_t                         stage_row_data;
  word_t                             stage_word;
  tab_word_t  [COPIES-1:0][1:0][1:0] tab_rdata;  // per copy, buffer and bank

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= fill_valid;
      write_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      stage_q       <= fill;
      stage_first_q <= fill_first;
    end
    if (stage_valid_q) begin
      write_buf_q  <= stage_q.buf_sel;
      write_bank_q <= stage_bank;
      write_addr_q <= stage_addr;
      write_row_q  <= stage_row_data;
    end
  end

  assign stage_bin = bin_index_t'(stage_q.bin);
  assign stage_bank = stage_bin[0];
  assign stage_row = stage_bin[BW-1:1];
  assign stage_addr = tab_addr(stage_row);
  assign stage_forward = write_valid_q && (write_buf_q == stage_q.buf_sel)
                      && (write_bank_q == stage_bank) && (write_addr_q == stage_addr);
  assign stage_old_row = stage_forward ? write_row_q : tab_rdata[0][stage_q.buf_sel][stage_bank];
  assign stage_old = tab_entry(stage_old_row, tab_slot(stage_row));
  assign stage_new.head = index_t'(stage_q.id);
  assign stage_new.remain = stage_first_q ? '0 : stage_old.remain + 1'b1;

  always_comb begin
    stage_row_data = stage_old_row;
    for (int s = 0; s < int'(PER_ROW); s++) begin
      if (tab_slot(stage_row) == slot_t'(s)) stage_row_data[s*ENTRY_W+:ENTRY_W] = stage_new;
    end
  end

  always_comb begin
    stage_word         = '0;
    stage_word.next    = hit_id_t'(stage_old.head);
    stage_word.hit.id  = stage_q.id;
    stage_word.hit.bin = stage_q.bin;
    stage_word.hit.phi = stage_q.phi;
    stage_word.hit.z   = stage_q.z;
  end

  // READ COPIES
  // Each copy has its own hit RAM and table per buffer and bank, all written
  // by the fill stage, and serves its own readers.
  logic     [READERS-1:0][1:0] lookup_need;
  logic     [READERS-1:0]      lookup_grant;
  row_t     [READERS-1:0][1:0] lookup_row;
  index_t   [READERS-1:0][1:0] lookup_head;
  index_t   [READERS-1:0][1:0] lookup_remain;
  logic     [READERS-1:0][1:0] reader_req;
  logic     [READERS-1:0][1:0] reader_grant;
  index_t   [READERS-1:0][1:0] reader_addr;
  logic     [READERS-1:0][1:0] reader_last;
  logic     [READERS-1:0][1:0] fresh;
  lst_hit_t [READERS-1:0][1:0] reader_hit;
  hit_id_t  [READERS-1:0][1:0] reader_next;
  logic     [READERS-1:0][1:0] reader_end;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    localparam int unsigned SIZE = copy_size(c);

    if (SIZE == 0) begin : g_no_readers
      $error("lst_store: read copy %0d has no reader", c);
    end

    logic     [     1:0]           read_en;  // per bank
    index_t   [     1:0]           read_addr;
    logic     [     1:0]           read_last;
    logic     [     1:0][SIZE-1:0] read_grant_q;  // whose word is on the RAM output
    logic     [     1:0]           read_last_q;
    logic     [     1:0]           read_buf_q;
    word_t    [     1:0]           read_word;
    word_t    [     1:0][     1:0] bank_rdata;  // per buffer and bank
    lst_hit_t [     1:0]           read_hit;
    hit_id_t  [     1:0]           read_next;
    logic     [     1:0][SIZE-1:0] bank_req;
    logic     [     1:0][SIZE-1:0] bank_grant;

    logic     [SIZE-1:0][     1:0] copy_need;
    logic     [SIZE-1:0]           copy_grant;
    row_t     [SIZE-1:0][     1:0] copy_row;
    row_t     [     1:0]           lookup_at;  // row of each bank's lookup port
    index_t   [     1:0]           copy_head;
    index_t   [     1:0]           copy_remain;
    logic     [     1:0]           lookup_used;  // per bank
    logic     [     1:0]           lookup_buf_q;
    slot_t    [     1:0]           lookup_slot_q;
    index_t   [SIZE-1:0][     1:0] copy_addr;
    logic     [SIZE-1:0][     1:0] copy_last;

    // Readers of this copy
    for (genvar s = 0; s < SIZE; s++) begin : g_member
      localparam int unsigned R = copy_member(c, s);

      assign copy_need[s]     = lookup_need[R];
      assign copy_row[s]      = lookup_row[R];
      assign copy_addr[s]     = reader_addr[R];
      assign copy_last[s]     = reader_last[R];
      assign lookup_grant[R]  = copy_grant[s];
      assign lookup_head[R]   = copy_head;
      assign lookup_remain[R] = copy_remain;
      assign reader_hit[R]    = read_hit;
      assign reader_next[R]   = read_next;
      assign reader_end[R]    = read_last_q;

      for (genvar p = 0; p < 2; p++) begin : g_bank
        assign bank_req[p][s]     = reader_req[R][p];
        assign reader_grant[R][p] = bank_grant[p][s];
        assign fresh[R][p]        = read_grant_q[p][s];
      end
    end

    // HIT BANKS AND TABLES
    // The fill writes one buffer while the readers use the other, so each
    // one-port RAM and each table read port has a single role at a time.
    // Only copy 0 reads the table row for the fill stage.
    for (genvar b = 0; b < 2; b++) begin : g_buf
      for (genvar p = 0; p < 2; p++) begin : g_bank
        logic      ram_write;
        logic      ram_read;
        index_t    ram_addr;
        logic      tab_fill_read;
        logic      tab_lookup_read;
        tab_addr_t tab_read_addr;
        logic      tab_write;

        assign ram_write = stage_valid_q && (stage_q.buf_sel == 1'(b)) && (stage_bank == 1'(p));
        assign ram_read  = read_en[p] && (proc_buf == 1'(b));
        assign ram_addr  = ram_write ? index_t'(stage_q.id) : read_addr[p];

        lst_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(HITS)
        ) u_ram (
            .clk  (clk),
            .en   (ram_write || ram_read),
            .we   (ram_write),
            .addr (ram_addr),
            .wdata(stage_word),
            .rdata(bank_rdata[b][p])
        );

        assign tab_fill_read = (c == 0) && fill_now[b] && (fill_bank == 1'(p));
        assign tab_lookup_read = lookup_used[p] && (proc_buf == 1'(b));
        assign tab_read_addr = tab_fill_read ? tab_addr(fill_row) : tab_addr(lookup_at[p]);
        assign tab_write = ram_write;

        lst_ram_1r1w #(
            .WIDTH(TAB_W),
            .DEPTH(TAB_ROWS)
        ) u_table (
            .clk  (clk),
            .re   (tab_fill_read || tab_lookup_read),
            .raddr(tab_read_addr),
            .rdata(tab_rdata[c][b][p]),
            .we   (tab_write),
            .waddr(stage_addr),
            .wdata(stage_row_data)
        );
      end
    end

    // LOOKUP PORTS
    // Each bank's head and count-1 table of the processing buffer has one
    // lookup port, so a bank starts at most one chain per cycle, which keeps
    // up with its one hit per cycle. A round-robin first pick takes the ports
    // its request needs, and the lowest-numbered other reader whose request
    // needs only the port left takes that one.
    logic [SIZE-1:0] lookup_want;
    logic [SIZE-1:0] first_grant;
    logic [SIZE-1:0] second_grant;
    logic [     1:0] first_need;

    for (genvar s = 0; s < SIZE; s++) begin : g_want
      assign lookup_want[s] = copy_need[s] != '0;
    end

    if (SIZE > 1) begin : g_lookup_arb
      lst_rr_arb #(
          .N(SIZE)
      ) u_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (lookup_want),
          .take (1'b1),
          .grant(first_grant)
      );
    end else begin : g_lookup_single
      assign first_grant = lookup_want;
    end

    always_comb begin
      logic [1:0] taken;
      first_need = '0;
      for (int s = 0; s < int'(SIZE); s++) begin
        first_need = first_need | ({2{first_grant[s]}} & copy_need[s]);
      end
      taken = first_need;
      second_grant = '0;
      for (int s = 0; s < int'(SIZE); s++) begin
        if (lookup_want[s] && !first_grant[s] && ((copy_need[s] & taken) == '0)) begin
          second_grant[s] = 1'b1;
          taken = taken | copy_need[s];
        end
      end
    end

    assign copy_grant = first_grant | second_grant;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        lookup_at[p] = '0;
        for (int s = 0; s < int'(SIZE); s++) begin
          lookup_at[p] = lookup_at[p]
                       | ({(BW - 1) {copy_grant[s] && copy_need[s][p]}} & copy_row[s][p]);
        end
      end
    end

    // The looked-up entry is on the table output in the next cycle, where the
    // reader that won the port queues it as a chain.
    for (genvar p = 0; p < 2; p++) begin : g_lookup
      entry_t lookup_entry;

      always_comb begin
        lookup_used[p] = 1'b0;
        for (int s = 0; s < int'(SIZE); s++) begin
          lookup_used[p] = lookup_used[p] | (copy_grant[s] && copy_need[s][p]);
        end
      end

      always_ff @(posedge clk) begin
        if (lookup_used[p]) begin
          lookup_buf_q[p]  <= proc_buf;
          lookup_slot_q[p] <= tab_slot(lookup_at[p]);
        end
      end

      assign lookup_entry   = tab_entry(tab_rdata[c][lookup_buf_q[p]][p], lookup_slot_q[p]);
      assign copy_head[p]   = lookup_entry.head;
      assign copy_remain[p] = lookup_entry.remain;
    end

    // BANK ARBITRATION AND CHAIN READS
    // The next pointer goes from the RAM output through the buffer, pointer
    // and grant muxes straight back to the RAM address, so a bank follows a
    // chain at one hit per cycle. The grant depends on flops only.
    for (genvar p = 0; p < 2; p++) begin : g_port
      if (SIZE > 1) begin : g_arb
        lst_rr_arb #(
            .N(SIZE)
        ) u_arb (
            .clk  (clk),
            .rst_n(rst_n),
            .req  (bank_req[p]),
            .take (1'b1),
            .grant(bank_grant[p])
        );
      end else begin : g_single
        assign bank_grant[p] = bank_req[p];
      end

      always_comb begin
        read_addr[p] = '0;
        read_last[p] = 1'b0;
        for (int s = 0; s < int'(SIZE); s++) begin
          read_addr[p] = read_addr[p] | ({IW{bank_grant[p][s]}} & copy_addr[s][p]);
          read_last[p] = read_last[p] | (bank_grant[p][s] & copy_last[s][p]);
        end
      end

      assign read_en[p]   = |bank_grant[p];
      assign read_word[p] = read_buf_q[p] ? bank_rdata[1][p] : bank_rdata[0][p];
      assign read_hit[p]  = read_word[p].hit;
      assign read_next[p] = read_word[p].next;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_grant_q[p] <= '0;
          read_last_q[p]  <= 1'b0;
          read_buf_q[p]   <= 1'b0;
        end else begin
          read_grant_q[p] <= rd_flush ? '0 : bank_grant[p];
          if (read_en[p]) begin
            read_last_q[p] <= read_last[p];
            read_buf_q[p]  <= proc_buf;
          end
        end
      end
    end
  end

  // READERS
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    lst_store_reader #(
        .CFG  (CFG),
        .PAIR (r >= LANE_READERS),
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_reader (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (rd_flush),
        .req_valid    (rd_req_valid[r]),
        .req_ready    (rd_req_ready[r]),
        .req          (rd_req[r]),
        .rsp_valid    (rd_rsp_valid[r]),
        .rsp_ready    (rd_rsp_ready[r]),
        .rsp          (rd_rsp[r]),
        .lookup_need  (lookup_need[r]),
        .lookup_grant (lookup_grant[r]),
        .lookup_row   (lookup_row[r]),
        .lookup_head  (lookup_head[r]),
        .lookup_remain(lookup_remain[r]),
        .bank_req     (reader_req[r]),
        .grant        (reader_grant[r]),
        .read_addr    (reader_addr[r]),
        .read_last    (reader_last[r]),
        .fresh        (fresh[r]),
        .read_hit     (reader_hit[r]),
        .read_next    (reader_next[r]),
        .read_end     (reader_end[r])
    );
  end

  // SEED LIST
  if (SEED_LIST) begin : g_seed
    word_t [1:0] seed_rdata;
    logic        seed_buf_q;
    word_t       seed_word;

    always_comb begin
      seed_word         = '0;
      seed_word.hit.id  = fill.id;
      seed_word.hit.bin = fill.bin;
      seed_word.hit.phi = fill.phi;
      seed_word.hit.z   = fill.z;
    end

    for (genvar b = 0; b < 2; b++) begin : g_buf
      logic   ram_write;
      logic   ram_read;
      index_t ram_addr;

      assign ram_write = fill_now[b];
      assign ram_read  = seed_rd_en && (proc_buf == 1'(b));
      assign ram_addr  = ram_write ? index_t'(fill.id) : index_t'(seed_rd_idx);

      lst_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(HITS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_write || ram_read),
          .we   (ram_write),
          .addr (ram_addr),
          .wdata(seed_word),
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
    a_rsp_in_flight : assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid[r] |-> outstanding_q[r] != '0);
    a_flush_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      rd_flush |=> !rd_rsp_valid[r]);
    a_proc_buf_held : assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q[r] != '0 |-> $stable(proc_buf));
    // verilog_format: on

    // A reader that keeps asking gets its lookup and each bank within one
    // turn of every other reader of its copy
    localparam int unsigned SHARE = copy_size(reader_copy(COPIES, LANE_READERS, r));

    logic       lookup_want;
    logic [7:0] lookup_wait_q;

    assign lookup_want = lookup_need[r] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lookup_wait_q <= '0;
      end else begin
        lookup_wait_q <= (lookup_want && !lookup_grant[r]) ? lookup_wait_q + 1'b1 : '0;
      end
    end

    a_lookup_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_want |-> (lookup_wait_q < 8'(SHARE))
        && ((lookup_wait_q != 8'(SHARE - 1)) || lookup_grant[r]));

    for (genvar p = 0; p < 2; p++) begin : g_bank
      logic [7:0] wait_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else begin
          wait_q <= (reader_req[r][p] && !reader_grant[r][p]) ? wait_q + 1'b1 : '0;
        end
      end

      a_turn_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        reader_req[r][p] |-> (wait_q < 8'(SHARE))
          && ((wait_q != 8'(SHARE - 1)) || reader_grant[r][p]));
    end
  end

  // verilog_format: off
  for (genvar c = 0; c < COPIES; c++) begin : g_check_copy
    for (genvar p = 0; p < 2; p++) begin : g_bank
      logic [copy_size(c)-1:0] port_users;

      for (genvar s = 0; s < copy_size(c); s++) begin : g_user
        assign port_users[s] = g_copy[c].copy_grant[s] && g_copy[c].copy_need[s][p];
      end

      a_one_lookup : assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(port_users));
      a_one_grant : assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(g_copy[c].bank_grant[p]));
      a_read_not_filled : assert property (@(posedge clk) disable iff (!rst_n)
        g_copy[c].read_en[p] && stage_valid_q |-> stage_q.buf_sel != proc_buf);
      a_lookup_not_filled : assert property (@(posedge clk) disable iff (!rst_n)
        g_copy[c].lookup_used[p] && fill_valid |-> fill.buf_sel != proc_buf);
    end

    // Every copy takes the fill stage's writes in the same cycle as copy 0,
    // and two copies that read one address return one word
    for (genvar b = 0; b < 2; b++) begin : g_buf
      for (genvar p = 0; p < 2; p++) begin : g_bank
        logic same_word;
        logic same_row;
        logic same_word_q;
        logic same_row_q;

        assign same_word = g_copy[c].g_buf[b].g_bank[p].ram_read
            && g_copy[0].g_buf[b].g_bank[p].ram_read && !g_copy[0].g_buf[b].g_bank[p].ram_write
            && (g_copy[c].g_buf[b].g_bank[p].ram_addr == g_copy[0].g_buf[b].g_bank[p].ram_addr);
        assign same_row = g_copy[c].g_buf[b].g_bank[p].tab_lookup_read
            && (g_copy[0].g_buf[b].g_bank[p].tab_lookup_read
                || g_copy[0].g_buf[b].g_bank[p].tab_fill_read)
            && (g_copy[c].g_buf[b].g_bank[p].tab_read_addr
                == g_copy[0].g_buf[b].g_bank[p].tab_read_addr);

        a_copy_write : assert property (@(posedge clk) disable iff (!rst_n)
          (g_copy[c].g_buf[b].g_bank[p].ram_write == g_copy[0].g_buf[b].g_bank[p].ram_write)
          && (g_copy[c].g_buf[b].g_bank[p].tab_write == g_copy[0].g_buf[b].g_bank[p].tab_write)
          && (!g_copy[c].g_buf[b].g_bank[p].ram_write
              || (g_copy[c].g_buf[b].g_bank[p].ram_addr == g_copy[0].g_buf[b].g_bank[p].ram_addr)));
        // The read is registered here because the simulator failed the same
        // check written with |=> in cycles after no common read
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            same_word_q <= 1'b0;
            same_row_q  <= 1'b0;
          end else begin
            same_word_q <= same_word;
            same_row_q  <= same_row;
          end
        end

        a_copy_word : assert property (@(posedge clk) disable iff (!rst_n)
          same_word_q |-> g_copy[c].bank_rdata[b][p] == g_copy[0].bank_rdata[b][p]);
        a_copy_row : assert property (@(posedge clk) disable iff (!rst_n)
          same_row_q |-> tab_rdata[c][b][p] == tab_rdata[0][b][p]);
      end
    end
  end

  a_fill_proc_excl : assert property (@(posedge clk) disable iff (!rst_n)
    !(fill_valid && proc_valid && (fill.buf_sel == proc_buf)));
  // The write stage of a buffer's last fill ends before its processing starts
  a_stage_proc_excl : assert property (@(posedge clk) disable iff (!rst_n)
    !(stage_valid_q && proc_valid && (stage_q.buf_sel == proc_buf)));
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
