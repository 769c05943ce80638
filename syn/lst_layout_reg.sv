// Wide, slowly changing layout input held in flops and written a word at a time.
module lst_layout_reg #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned WORD_W = 32,
    localparam int unsigned WORDS  = (WIDTH + WORD_W - 1) / WORD_W,
    localparam int unsigned ADDR_W = WORDS > 1 ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [WORD_W-1:0] data,
    output logic [ WIDTH-1:0] q
);

  // The last word may be partial
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    localparam int unsigned LSB = w * WORD_W;
    localparam int unsigned BITS = (WIDTH - LSB < WORD_W) ? WIDTH - LSB : WORD_W;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        q[LSB+:BITS] <= '0;
      end else if (write && (addr == ADDR_W'(w))) begin
        q[LSB+:BITS] <= data[BITS-1:0];
      end
    end
  end

endmodule
