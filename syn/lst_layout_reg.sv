// Wide, slowly changing layout input held in flops and written a word at a time.
module lst_layout_reg #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned WORD_W = 32,
    localparam int unsigned WORDS = (WIDTH + WORD_W - 1) / WORD_W,
    localparam int unsigned ADDR_W = WORDS > 1 ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [WORD_W-1:0] data,
    output logic [ WIDTH-1:0] q
);

  logic [WORDS*WORD_W-1:0] words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= '0;
    end else if (write) begin
      for (int w = 0; w < WORDS; w++) begin
        if (addr == ADDR_W'(w)) words[w*WORD_W+:WORD_W] <= data;
      end
    end
  end

  assign q = words[WIDTH-1:0];

endmodule
