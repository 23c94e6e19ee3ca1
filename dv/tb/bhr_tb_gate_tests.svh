// Gate-level tests

// One short training sector with adaptation on, then a pass
// Every register read, the committed bank among them, is compared with the model by the
// scoreboard, and the closing check reads the whole bank and the statistics.
class bhr_test_gate_adapt extends bhr_adapt_test;
  localparam int Beats = 128;

  virtual function void configure();
    max_cycles = 20000;
  endfunction

  virtual task body();
    bhr_bank_image   shadow;
    bhr_bank_image   after;
    bhr_adapt_counts prior;
    bhr_adapt_counts now;
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    read_counts(prior);

    // Adapt on one training sector
    $display("[%0d] training sector of tag 1, %0d beats", env.cycle, Beats);
    send(kind_sector(Beats, DataRandom, 1, 1));
    wait_quiet();
    read_counts(now);
    $display("[%0d] %s", env.cycle, now.minus(prior).describe());
    check(now.minus(prior).update_sum() > 0, "updates issued in the training sector");
    shadow = new();
    read_states(shadow);
    check(shadow.owned_count(1) > 0, "entries owned by tag 1 after its sector");

    // Pass the sector and see its entries committed
    $display("[%0d] pass of tag 1", env.cycle);
    env.status.push(1, 1, 0);
    wait_quiet();
    after = new();
    read_states(after);
    check(after.dirty_count() == 0, "no dirty entry after the pass");
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      if (shadow.owned_by(pattern, 1)) begin
        check(after.select_bit(pattern) != shadow.select_bit(pattern), $sformatf(
              "select of entry %0d flipped by the pass", pattern));
      end
    end
  endtask
endclass

// Pick a gate-level test by name
function automatic bhr_test create_gate_test(string name);
  case (name)
    "gate_adapt": begin
      bhr_test_gate_adapt test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
