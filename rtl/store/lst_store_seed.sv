// Seed list of the hit store: every hit of a buffer in fill order, one cycle read latency.
module lst_store_seed
  import lst_pkg::*;
#(
    parameter lst_cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic       fill_valid,
    input lst_fill_t  fill,
    input logic [1:0] fill_now,    // per buffer
    input logic       proc_buf,

    input  logic     seed_rd_en,
    input  hit_id_t  seed_rd_idx,
    output lst_hit_t seed_rd_hit
);

  localparam int unsigned HITS = CFG.hit_count;
  localparam int unsigned WORD_W = 64;
  typedef logic [$clog2(HITS)-1:0] index_t;

  typedef struct packed {
    logic [WORD_W-$bits(lst_hit_t)-1:0] spare;
    lst_hit_t                           hit;
  } word_t;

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

  // BUFFERS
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

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_seed_not_filled : assert property (@(posedge clk) disable iff (!rst_n)
    seed_rd_en && fill_valid |-> fill.buf_sel != proc_buf);
  a_seed_index : assert property (@(posedge clk) disable iff (!rst_n)
    seed_rd_en |-> 32'(seed_rd_idx) < HITS);
  // verilog_format: on
`endif

endmodule
