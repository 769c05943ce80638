// Control outputs of the netlist out of reset, with every flop starting at X.
`timescale 1ps / 1ps

module tb_reset_x;

  localparam int LAYERS = 6;
  localparam int CLOCK_HALF_PERIOD = 1389;  // ps, 360 MHz
  localparam int FREE_CYCLES = 2;  // clocks before the reset falls
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 4;  // past the two-flop reset synchronizer
  localparam int CONTROL_BITS = LAYERS + 4;

  logic                     clk;
  logic                     rst_n;
  logic [       LAYERS-1:0] s_hit_tvalid;
  logic [       LAYERS-1:0] s_hit_tready;
  logic [LAYERS * 64 - 1:0] s_hit_tdata;
  logic                     m_trk_tvalid;
  logic                     m_trk_tready;
  logic [             63:0] m_trk_tdata;
  logic                     m_trk_tlast;
  logic [             15:0] paddr;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  logic                     pready;
  logic [             31:0] prdata;
  logic                     pslverr;

  lst_top_netlist u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_hit_tvalid(s_hit_tvalid),
      .s_hit_tready(s_hit_tready),
      .s_hit_tdata (s_hit_tdata),
      .m_trk_tvalid(m_trk_tvalid),
      .m_trk_tready(m_trk_tready),
      .m_trk_tdata (m_trk_tdata),
      .m_trk_tlast (m_trk_tlast),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // CONTROL OUTPUTS
  wire [CONTROL_BITS-1:0] control = {pslverr, pready, m_trk_tlast, m_trk_tvalid, s_hit_tready};

  function automatic string control_name(input int bit_index);
    if (bit_index < LAYERS) return $sformatf("s_hit_tready[%0d]", bit_index);
    case (bit_index - LAYERS)
      0: return "m_trk_tvalid";
      1: return "m_trk_tlast";
      2: return "pready";
      default: return "pslverr";
    endcase
  endfunction

  function automatic int unknown_bits();
    int count;
    count = 0;
    for (int i = 0; i < CONTROL_BITS; i++) begin
      if ($isunknown(control[i])) count++;
    end
    return count;
  endfunction

  // SEQUENCE
  // The inputs idle at known values throughout, so that an unknown output
  // can only come from the flops.
  int failures;
  int unknown_before;

  initial begin
    failures     = 0;
    rst_n        = 1'b1;
    s_hit_tvalid = '0;
    s_hit_tdata  = '0;
    m_trk_tready = 1'b1;
    paddr        = '0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;

    // Before the first edge every flop is X. Were every control output known
    // here, the cell models would have set the flops, and the check below
    // would prove nothing.
    #1;
    unknown_before = unknown_bits();
    $display("INFO before the first edge: %0d of %0d control output bits unknown", unknown_before,
             CONTROL_BITS);
    if (unknown_before == 0) begin
      $display("FAIL every control output is known before the first edge");
      failures++;
    end

    // The clock runs for a few cycles before the reset, as after power-up
    repeat (FREE_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Cycle 1 is the first cycle after the reset ends
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      for (int i = 0; i < CONTROL_BITS; i++) begin
        if ($isunknown(control[i])) begin
          $display("FAIL cycle %0d after reset: %s is %b", cycle, control_name(i), control[i]);
          failures++;
        end
      end
      $display("INFO cycle %0d after reset: pslverr pready tlast tvalid tready[5:0] %b", cycle,
               control);
    end

    if (failures == 0) $display("reset X check: %0d passed, 0 failed", CHECK_CYCLES);
    else $display("reset X check: 0 passed, %0d failed", failures);
    $finish;
  end

endmodule
