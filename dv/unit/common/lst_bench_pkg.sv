// Checking skeleton shared by the fit and dedup testbenches.
package lst_bench_pkg;
  import lst_pkg::*;

  // PASS AND FAIL TALLY
  class tally_c;
    int passed = 0;
    int failed = 0;
    int cycle = 0;
    int shown;  // failures printed before the tally goes quiet

    function new(int shown = 40);
      this.shown = shown;
    endfunction

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= shown) $display("FAIL [cycle %0d] %s", cycle, what);
      end
    endfunction

    // Once per rising edge
    function void tick(int watchdog);
      cycle++;
      if (cycle > watchdog) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        failed++;
        finish("watchdog");
      end
    endfunction

    // The closing line is what the test target looks for
    function void finish(string name);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "%s failed", name);
      $finish;
    endfunction
  endclass

  // RANDOM STREAM
  // Xorshift, so every stream is reproducible on its own seed
  class rng_c;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % (high - low + 1));
    endfunction

    function longint signed_bits(int bits);
      return longint'(range(-(1 << (bits - 1)), (1 << (bits - 1)) - 1));
    endfunction

    function bit percent(int chance);
      return range(1, 100) <= chance;
    endfunction
  endclass

  // ITEM SOURCE
  // Items offered in queue order, each not before its cycle, with random
  // idle cycles. The note travels with the item for the testbench's use.
  class item_source_c;
    lst_item_t items      [$];
    int        notes      [$];
    int        at         [$];
    int        gap_percent     = 0;
    rng_c      rng;

    function new(int unsigned seed);
      rng = new(seed);
    endfunction

    function void push(lst_item_t item, int note = 0, int earliest = 0);
      items.push_back(item);
      notes.push_back(note);
      at.push_back(earliest);
    endfunction

    function int size();
      return items.size();
    endfunction

    function void clear();
      items.delete();
      notes.delete();
      at.delete();
    endfunction

    // Whether the head is offered in this cycle
    function bit offer(int now, output lst_item_t item, output int note);
      item = '0;
      note = 0;
      if (items.size() == 0 || at[0] > now || rng.percent(gap_percent)) return 0;
      item = items[0];
      note = notes[0];
      return 1;
    endfunction

    function void take(output lst_item_t item, output int note);
      item = items.pop_front();
      note = notes.pop_front();
      void'(at.pop_front());
    endfunction
  endclass

  // ITEM CHECKER
  // Expected items of one output in order. An expected drop stands for an
  // item that the unit must discard and flag on its drop strobe.
  class item_checker_c;
    string     name;
    tally_c    tally;
    lst_item_t items [$];
    bit        drops [$];

    function new(string name, tally_c tally);
      this.name  = name;
      this.tally = tally;
    endfunction

    function void expect_item(lst_item_t item, bit drop = 0);
      items.push_back(item);
      drops.push_back(drop);
    endfunction

    function int pending();
      return items.size();
    endfunction

    function void clear();
      items.delete();
      drops.delete();
    endfunction

    // One cycle of the output. Returns 1 with the expected item when the
    // cycle used one.
    function bit observe(bit valid, lst_item_t item, bit drop, output lst_item_t expected,
                         output bit expected_drop);
      expected = '0;
      expected_drop = 0;
      if (!valid && !drop) return 0;
      if (items.size() == 0) begin
        tally.check(0, $sformatf(
                    "%s: unexpected %s%s", name, drop ? "drop of " : "", show_item(item)));
        return 0;
      end
      expected = items.pop_front();
      expected_drop = drops.pop_front();
      tally.check(drop == expected_drop, $sformatf(
                  "%s: drop %0b of %s, expected %0b", name, drop, show_item(expected), expected_drop
                  ));
      if (valid) begin
        tally.check(item === expected, $sformatf(
                    "%s: got %s, expected %s", name, show_item(item), show_item(expected)));
      end
      return 1;
    endfunction
  endclass

  // ITEM TEXT
  function automatic string show_item(lst_item_t it);
    if (it.kind == ITEM_CAND) begin
      return $sformatf(
          "CAND e%0d seed %0d road %0d par %0d %0d %0d %0d chi2 %0d",
          it.cand.engine,
          it.cand.seed_idx,
          it.cand.road,
          it.cand.par.curv,
          it.cand.par.phi0,
          it.cand.par.z0,
          it.cand.par.tanl,
          it.cand.chi2
      );
    end
    return $sformatf(
        "%s tag %0d prefix %0d/%0d cands %0d cut %b ctrunc %b",
        (it.kind == ITEM_START) ? "START" : "END",
        it.mark.ctx.tag,
        it.mark.prefix[0],
        it.mark.prefix[1],
        it.mark.cands,
        it.mark.flags.cut,
        it.mark.flags.cand_trunc
    );
  endfunction

endpackage
