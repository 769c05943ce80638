// Unit testbench of the seed-parameter stage against the specification's formula.
module tb_expand_par;
  import lst_pkg::*;
  import lst_bench_pkg::*;

  localparam lst_cfg_t CFG = CFG_DEFAULT;
  localparam int CHANNELS = 3;  // way 0 of the one-way unit, ways 0 and 1 of the two-way unit
  localparam int WATCHDOG = 400_000;
  localparam longint PAR_HIGH = 131071;
  localparam longint PAR_LOW = -131072;

  logic                          clk;
  logic                          rst_n;
  logic                          flush;
  lst_seed_coef_t                coef;

  logic           [CHANNELS-1:0] in_valid;
  logic           [CHANNELS-1:0] in_ready;
  lst_triplet_t   [CHANNELS-1:0] in;
  logic           [CHANNELS-1:0] out_valid;
  logic           [CHANNELS-1:0] out_ready;
  lst_trip_t      [CHANNELS-1:0] out;

  // UNITS UNDER TEST
  lst_expand_par #(
      .CFG (CFG),
      .WAYS(1)
  ) u_one (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .coef     (coef),
      .in_valid (in_valid[0]),
      .in_ready (in_ready[0]),
      .in       (in[0]),
      .out_valid(out_valid[0]),
      .out_ready(out_ready[0]),
      .out      (out[0])
  );

  lst_expand_par #(
      .CFG (CFG),
      .WAYS(2)
  ) u_two (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .coef     (coef),
      .in_valid (in_valid[2:1]),
      .in_ready (in_ready[2:1]),
      .in       (in[2:1]),
      .out_valid(out_valid[2:1]),
      .out_ready(out_ready[2:1]),
      .out      (out[2:1])
  );

  // CLOCK AND TALLY
  tally_c tally = new(20);
  rng_c   stim = new(32'h5EED_0001);

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) tally.tick(WATCHDOG);

  // REFERENCE
  // par_j = sat18((c_j0 * v_s + c_j1 * v_x + c_j2 * v_y + 2048) >>> 12), with
  // v the phi strip for curvature and phi0 and the z value for z0 and tanl
  int sat_high;  // sums past either end, and sums exactly at either end
  int sat_low;
  int at_high;
  int at_low;

  function automatic longint hit_value(input lst_hit_t h, input int j);
    return (j < 2) ? longint'({1'b0, h.phi}) : longint'(h.z);
  endfunction

  function automatic longint unsaturated(input lst_seed_coef_t c, input lst_triplet_t t,
                                         input int j);
    longint sum;
    sum = longint'(c[j][0]) * hit_value(t.hit_s, j) + longint'(c[j][1]) * hit_value(t.hit_x, j) +
        longint'(c[j][2]) * hit_value(t.hit_y, j) + 2048;
    return sum >>> 12;
  endfunction

  function automatic par_t clamp(input longint value);
    if (value > PAR_HIGH) return par_t'(PAR_HIGH);
    if (value < PAR_LOW) return par_t'(PAR_LOW);
    return par_t'(value);
  endfunction

  // The parameters follow the triplet's own fields
  function automatic lst_trip_t reference(input lst_seed_coef_t c, input lst_triplet_t t);
    lst_par_t par;
    par_t p[4];
    for (int j = 0; j < 4; j++) begin
      longint value;
      value = unsaturated(c, t, j);
      p[j]  = t.none ? par_t'(0) : clamp(value);
      if (!t.none) begin
        if (value > PAR_HIGH) sat_high++;
        if (value < PAR_LOW) sat_low++;
        if (value == PAR_HIGH) at_high++;
        if (value == PAR_LOW) at_low++;
      end
    end
    par.curv = p[0];
    par.phi0 = p[1];
    par.z0   = p[2];
    par.tanl = p[3];
    return lst_trip_t'({t, par});
  endfunction

  function automatic string item_text(input lst_trip_t t);
    return $sformatf(
        "seed %0d road %0d last %0b none %0b item %0d overflow %0b s %0d/%0d x %0d/%0d y %0d/%0d par %0d %0d %0d %0d",
        t.seed_idx,
        t.road,
        t.last,
        t.none,
        t.item,
        t.overflow,
        t.hit_s.phi,
        int'(t.hit_s.z),
        t.hit_x.phi,
        int'(t.hit_x.z),
        t.hit_y.phi,
        int'(t.hit_y.z),
        int'(t.par.curv),
        int'(t.par.phi0),
        int'(t.par.z0),
        int'(t.par.tanl)
    );
  endfunction

  // RANDOM SOURCE
  // The testbench's own stream, so that the stimulus does not depend on
  // anything the simulator draws elsewhere
  function automatic int unsigned rng();
    return stim.next();
  endfunction

  function automatic int unsigned rng_range(input int unsigned high);
    return int'(stim.range(0, high));
  endfunction

  function automatic lst_hit_t random_hit();
    lst_hit_t h;
    h.id  = hit_id_t'(rng());
    h.bin = bin_t'(rng());
    h.phi = phi_t'(rng());
    h.z   = z_t'(rng());
    // The ends of both ranges now and then
    case (rng_range(
        15
    ))
      0: h.phi = '1;
      1: h.phi = '0;
      2: h.z = z_t'(-2048);
      3: h.z = z_t'(2047);
      default: ;
    endcase
    return h;
  endfunction

  function automatic lst_triplet_t random_triplet();
    lst_triplet_t t;
    t.seed_idx = cnt_t'(rng());
    t.road     = ROAD_W'(rng());
    t.last     = 1'(rng());
    t.none     = (rng_range(9) == 0);
    t.hit_s    = random_hit();
    t.hit_x    = random_hit();
    t.hit_y    = random_hit();
    t.ka       = bin_t'(rng());
    t.kb       = bin_t'(rng());
    t.kc       = bin_t'(rng());
    t.item     = item_t'(rng());
    t.overflow = 1'(rng());
    return t;
  endfunction

  // Coefficients of every magnitude, so that sums fall inside the range as
  // well as past both ends
  function automatic lst_seed_coef_t random_coef();
    lst_seed_coef_t c;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 3; i++) begin
        c[j][i] = coef_t'(rng()) >>> rng_range(17);
        case (rng_range(
            19
        ))
          0: c[j][i] = coef_t'(18'h1FFFF);
          1: c[j][i] = coef_t'(18'h20000);
          2: c[j][i] = '0;
          default: ;
        endcase
      end
    end
    return c;
  endfunction

  // STREAMS
  // Each channel offers items from its own list and holds an offered item
  // until it is taken
  lst_triplet_t send     [CHANNELS] [$];
  lst_trip_t    expected [CHANNELS] [$];
  int           valid_pct[CHANNELS];
  int           ready_pct[CHANNELS];
  int           accepted [CHANNELS];
  int           delivered[CHANNELS];
  int           compared;
  int           first_out[CHANNELS];
  int           last_out [CHANNELS];
  bit           taken    [CHANNELS];
  bit           held     [CHANNELS];
  lst_trip_t    held_item[CHANNELS];

  always @(posedge clk) begin
    if (!rst_n) begin
      // A valid/ready sink takes nothing while it is in reset
      tally.check(in_ready == '0, $sformatf("reset: in_ready %b raised while in reset", in_ready));
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        // Output first, so that an item leaving in a flush cycle is still checked
        if (held[ch]) begin
          tally.check(out_valid[ch] && out[ch] == held_item[ch], $sformatf(
                      "channel %0d: a refused item changed or went away", ch));
        end
        held[ch] = out_valid[ch] && !out_ready[ch] && !flush;
        held_item[ch] = out[ch];
        if (out_valid[ch] && out_ready[ch]) begin
          if (expected[ch].size() == 0) begin
            tally.check(1'b0, $sformatf("channel %0d: unexpected item %s", ch, item_text(out[ch])));
          end else begin
            lst_trip_t want;
            want = expected[ch].pop_front();
            tally.check(out[ch] == want, $sformatf(
                        "channel %0d: item %s, expected %s", ch, item_text(out[ch]), item_text(want)
                        ));
          end
          compared++;
          if (delivered[ch] == 0) first_out[ch] = tally.cycle;
          last_out[ch] = tally.cycle;
          delivered[ch]++;
        end
        taken[ch] = in_valid[ch] && in_ready[ch];
        if (taken[ch]) begin
          if (!flush) expected[ch].push_back(reference(coef, in[ch]));
          void'(send[ch].pop_front());
          accepted[ch]++;
        end
        if (flush) expected[ch].delete();
      end
    end
  end

  // A reset empties the units, so nothing sent before it may come out
  always @(negedge rst_n) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      expected[ch].delete();
      held[ch]  = 1'b0;
      taken[ch] = 1'b0;
    end
  end

  always @(negedge clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!in_valid[ch] || taken[ch] || !rst_n) begin
        if (send[ch].size() != 0 && int'(rng_range(99)) < valid_pct[ch]) begin
          in_valid[ch] <= 1'b1;
          in[ch]       <= send[ch][0];
        end else begin
          in_valid[ch] <= 1'b0;
        end
      end
      out_ready[ch] <= int'(rng_range(99)) < ready_pct[ch];
    end
  end

  task automatic traffic(input int count);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int i = 0; i < count; i++) send[ch].push_back(random_triplet());
    end
  endtask

  // Waits until everything sent has come out
  task automatic drain(input string phase);
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      quiet++;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (send[ch].size() != 0 || expected[ch].size() != 0 || in_valid[ch]) quiet = 0;
      end
      if (tally.cycle > WATCHDOG - 10) break;
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      tally.check(expected[ch].size() == 0 && send[ch].size() == 0, $sformatf(
                  "%s: channel %0d left %0d unsent, %0d not delivered",
                  phase,
                  ch,
                  send[ch].size(),
                  expected[ch].size()
                  ));
    end
    tally.check(out_valid == '0, $sformatf("%s: an item came out after the last expected one", phase
                ));
  endtask

  task automatic set_rates(input int valid_percent, input int ready_percent);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      valid_pct[ch] = valid_percent;
      ready_pct[ch] = ready_percent;
    end
  endtask

  task automatic do_reset(input int cycles);
    #2 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
  endtask

  initial begin
    int earlier[CHANNELS];
    int stall_start;

    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    in = '0;
    out_ready = '0;
    coef = random_coef();
    compared = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      accepted[ch]  = 0;
      delivered[ch] = 0;
      held[ch]      = 1'b0;
      taken[ch]     = 1'b0;
    end
    set_rates(100, 100);
    repeat (3) @(posedge clk);

    // Access in the first cycle after reset
    traffic(4);
    @(negedge clk);
    #2 rst_n = 1'b1;
    drain("first_access");
    for (int ch = 0; ch < CHANNELS; ch++) begin
      tally.check(delivered[ch] == 4, $sformatf(
                  "first_access: channel %0d delivered %0d of 4", ch, delivered[ch]));
    end

    // Random items, coefficients and backpressure per way
    for (int set = 0; set < 40; set++) begin
      coef = random_coef();
      for (int ch = 0; ch < CHANNELS; ch++) begin
        valid_pct[ch] = 30 + int'(rng_range(70));
        ready_pct[ch] = 20 + int'(rng_range(80));
      end
      traffic(150);
      drain($sformatf("random %0d", set));
    end

    // Sums at and past both ends of the range: curvature goes from 131070 up
    // through 131073, phi0 from -131070 down through -131073
    begin
      lst_triplet_t t;
      coef = '0;
      coef[0] = '{coef_t'(4096), coef_t'(4096), coef_t'(8192)};
      coef[1] = '{coef_t'(-4096), coef_t'(-4096), coef_t'(-8192)};
      coef[2][0] = coef_t'(18'h1FFFF);
      coef[3][0] = coef_t'(18'h20000);
      set_rates(100, 100);
      for (int k = 0; k < 6; k++) begin
        t = random_triplet();
        t.none = 1'b0;
        t.hit_s.phi = '1;
        t.hit_x.phi = phi_t'(k / 2);
        t.hit_y.phi = phi_t'(k % 2);
        t.hit_s.z = (k < 3) ? z_t'(2047) : z_t'(-2048);
        for (int ch = 0; ch < CHANNELS; ch++) send[ch].push_back(t);
      end
      drain("bounds");
    end
    tally.check(sat_high > 0 && sat_low > 0, $sformatf(
                "saturation: %0d sums past the top and %0d past the bottom", sat_high, sat_low));
    tally.check(
        at_high > 0 && at_low > 0, $sformatf(
        "saturation: %0d sums exactly at the top and %0d exactly at the bottom", at_high, at_low));

    // One item a cycle on every way
    coef = random_coef();
    set_rates(100, 100);
    for (int ch = 0; ch < CHANNELS; ch++) delivered[ch] = 0;
    traffic(300);
    drain("rate");
    for (int ch = 0; ch < CHANNELS; ch++) begin
      real rate;
      rate = real'(delivered[ch]) / real'(last_out[ch] - first_out[ch] + 1);
      $display("rate: channel %0d, %0d items in %0d cycles", ch, delivered[ch],
               last_out[ch] - first_out[ch] + 1);
      tally.check(rate >= 1.0, $sformatf("rate: channel %0d at %.3f items per cycle", ch, rate));
    end

    // A stalled way must not stop the other way or the other unit
    coef = random_coef();
    set_rates(100, 100);
    ready_pct[2] = 0;
    traffic(400);
    repeat (50) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) earlier[ch] = delivered[ch];
    stall_start = accepted[2];
    repeat (200) @(posedge clk);
    tally.check(delivered[1] - earlier[1] == 200 && delivered[0] - earlier[0] == 200, $sformatf(
                "stall: ways beside the stalled one delivered %0d and %0d in 200 cycles",
                delivered[0] - earlier[0],
                delivered[1] - earlier[1]
                ));
    tally.check(delivered[2] == earlier[2] && accepted[2] == stall_start, $sformatf(
                "stall: the stalled way moved (%0d out, %0d in)",
                delivered[2] - earlier[2],
                accepted[2] - stall_start
                ));
    ready_pct[2] = 100;
    drain("stall");

    // Flush in mid-stream, then traffic again
    for (int round = 0; round < 10; round++) begin
      coef = random_coef();
      set_rates(80, 60);
      traffic(60);
      repeat (20 + rng_range(40)) @(posedge clk);
      @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        tally.check(out_valid[ch] == 1'b0, $sformatf("flush: channel %0d still has an output", ch));
      end
      drain($sformatf("flush %0d", round));
    end

    // Reset in mid-traffic, with an access in the first cycle after it
    for (int round = 0; round < 10; round++) begin
      coef = random_coef();
      set_rates(80, 60);
      traffic(60);
      repeat (20 + rng_range(40)) @(posedge clk);
      do_reset(1 + int'(rng_range(3)));
      for (int ch = 0; ch < CHANNELS; ch++) begin
        tally.check(out_valid[ch] == 1'b0, $sformatf("reset: channel %0d still has an output", ch));
      end
      drain($sformatf("reset %0d", round));
    end

    $display("%0d items accepted, %0d compared, sums past the top %0d and past the bottom %0d",
             accepted[0] + accepted[1] + accepted[2], compared, sat_high, sat_low);
    tally.finish("expand_par");
  end

endmodule
