// Register map of the specification, as regmap.py writes it, checked on the register block.
module tb_regs;
  import lst_pkg::*;

  localparam lst_cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned SEED = 32'h2468_1357;
  localparam int unsigned WATCHDOG = 1_000_000;
  localparam int unsigned ADDR_SPAN = 32'h1_0000;
  localparam string MAP_FILE = "regs.txt";

  logic                        clk;
  logic                        rst_n;
  logic           [APB_AW-1:0] paddr;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic           [      31:0] pwdata;
  logic           [       3:0] pstrb;
  logic           [       2:0] pprot;
  logic                        pready;
  logic           [      31:0] prdata;
  logic                        pslverr;
  lst_ing_tab_t   [LAYERS-1:0] ing_shadow;
  lst_eng_tab_t   [       1:0] eng_shadow;
  lst_fit_tab_t                fit_shadow;
  lst_dedup_tab_t              dedup_shadow;
  ver_t                        tab_version;
  logic                        tab_force;
  ver_t           [       9:0] stage_version;
  logic                        commit_pending;
  logic                        commit_armed;
  logic                        coef_req_valid;
  lst_coef_req_t               coef_req;
  lst_evstat_t                 stat;
  drop_count_t    [       1:0] minhit_drop;

  // Every stage follows the table version at once and nothing is in flight,
  // so no write is refused for protection.
  assign stage_version = {10{tab_version}};
  assign stat = '0;
  assign minhit_drop = '0;

  lst_csr #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .ing_shadow    (ing_shadow),
      .eng_shadow    (eng_shadow),
      .fit_shadow    (fit_shadow),
      .dedup_shadow  (dedup_shadow),
      .tab_version   (tab_version),
      .tab_force     (tab_force),
      .stage_version (stage_version),
      .commit_pending(commit_pending),
      .commit_armed  (commit_armed),
      .commit_bind   (1'b0),
      .idle          (1'b1),
      .coef_req_valid(coef_req_valid),
      .coef_req      (coef_req),
      .coef_rsp_valid(1'b0),
      .coef_rsp_data ('0),
      .stat_valid    (1'b0),
      .stat          (stat),
      .window_drop   ('0),
      .frame_drop    ('0),
      .chi_drop      (1'b0),
      .minhit_drop   (minhit_drop)
  );

  tb_apb_master #(
      .ADDR_WIDTH(APB_AW)
  ) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // CHECKS
  int unsigned passed;
  int unsigned failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %s", what);
    end
  endfunction

  function automatic void finish();
    check(u_apb.errors == 0, $sformatf("%0d APB protocol errors", u_apb.errors));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endfunction

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL watchdog: no finish after %0d cycles", WATCHDOG);
    failed++;
    finish();
  end

  // REGISTER LIST
  typedef struct {
    int unsigned   addr;
    string access;
    logic [31:0]   reset;
    logic [31:0]   pattern;  // bits written to test the register
    logic [31:0]   storage;  // bits that hold written data
    string         name;
  } register_t;

  register_t   registers[$];
  int unsigned by_addr  [int unsigned];

  task automatic load_map();
    int fd;
    register_t entry;
    fd = $fopen(MAP_FILE, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", MAP_FILE});
      finish();
    end
    while ($fscanf(
        fd,
        "%h %s %h %h %h %s\n",
        entry.addr,
        entry.access,
        entry.reset,
        entry.pattern,
        entry.storage,
        entry.name
    ) == 6) begin
      by_addr[entry.addr] = registers.size();
      registers.push_back(entry);
    end
    $fclose(fd);
    check(registers.size() > 0, {"no register in ", MAP_FILE});
    $display("%0d registers from %s", registers.size(), MAP_FILE);
  endtask

  // ACCESSES
  task automatic access (input bit write, input int unsigned addr, input logic [31:0] data,
                         output logic [31:0] rdata, output logic err);
    bit done;
    u_apb.transfer(write, APB_AW'(addr), data, write ? 4'hF : 4'h0, rdata, err, done);
    check(done, $sformatf("access to 0x%04h completed", addr));
  endtask

  task automatic expect_read(input int unsigned addr, input logic [31:0] value, input bit refused,
                             input string what);
    logic [31:0] rdata;
    logic err;
    access (1'b0, addr, '0, rdata, err);
    check(err == refused && rdata == value, $sformatf(
          "%s: read 0x%04h = 0x%08h, pslverr %0b, expected 0x%08h, pslverr %0b",
          what,
          addr,
          rdata,
          err,
          value,
          refused
          ));
  endtask

  task automatic expect_write(input int unsigned addr, input logic [31:0] data, input bit refused,
                              input string what);
    logic [31:0] rdata;
    logic err;
    access (1'b1, addr, data, rdata, err);
    check(err == refused, $sformatf(
          "%s: write 0x%08h to 0x%04h, pslverr %0b, expected %0b", what, data, addr, err, refused));
  endtask

  // Every word address: mapped ones read their reset value, others refuse
  task automatic sweep(input string what);
    for (int unsigned addr = 0; addr < ADDR_SPAN; addr += 4) begin
      if (by_addr.exists(addr)) begin
        expect_read(addr, registers[by_addr[addr]].reset, 1'b0, {
                    what, " ", registers[by_addr[addr]].name});
      end else begin
        expect_read(addr, '0, 1'b1, {what, " unmapped"});
      end
    end
  endtask

  // TESTS
  logic [31:0] written[int unsigned];

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    load_map();

    // Reset values and unmapped reads
    sweep("reset");

    // Unmapped and unaligned writes change nothing
    for (int unsigned addr = 0; addr < ADDR_SPAN; addr += 4) begin
      if (!by_addr.exists(addr)) expect_write(addr, $urandom, 1'b1, "unmapped");
    end
    foreach (registers[r]) begin
      for (int unsigned offset = 1; offset < 4; offset++) begin
        expect_write(registers[r].addr + offset, registers[r].pattern, 1'b1, {
                     "unaligned ", registers[r].name});
        expect_read(registers[r].addr + offset, '0, 1'b1, {"unaligned ", registers[r].name});
      end
    end
    sweep("after refused writes");

    // Read-only registers refuse writes and keep their value
    foreach (registers[r]) begin
      if (registers[r].access != "RO") continue;
      expect_write(registers[r].addr, registers[r].pattern, 1'b1, registers[r].name);
      expect_read(registers[r].addr, registers[r].reset, 1'b0, registers[r].name);
    end

    // Read-write registers hold exactly their fields
    foreach (registers[r]) begin
      logic [31:0] value;
      if (registers[r].access != "RW") continue;
      expect_write(registers[r].addr, registers[r].pattern, 1'b0, registers[r].name);
      expect_read(registers[r].addr, registers[r].storage, 1'b0, {
                  registers[r].name, " all field bits set"});
      expect_write(registers[r].addr, '0, 1'b0, registers[r].name);
      expect_read(registers[r].addr, '0, 1'b0, {registers[r].name, " all field bits clear"});
      value = $urandom & registers[r].pattern;
      expect_write(registers[r].addr, value, 1'b0, registers[r].name);
      written[registers[r].addr] = value & registers[r].storage;
    end

    // No two addresses share storage
    foreach (written[addr]) begin
      expect_read(addr, written[addr], 1'b0, {registers[by_addr[addr]].name, " random value"});
    end

    // Write-only registers act and read 0
    foreach (registers[r]) begin
      if (registers[r].access != "W") continue;
      expect_write(registers[r].addr, registers[r].pattern, 1'b0, registers[r].name);
      expect_read(registers[r].addr, '0, 1'b0, registers[r].name);
    end

    finish();
  end

endmodule
