// PAGE HOLDER ABORTED WITH ITS STORES IN TRANSPORT
// A VERIFY_AGG of 114 records holds 15 pool pages for the whole run, so the holder of each round
// takes the last page and the job after it waits for that page. The holder is aborted in the
// doubling steps of its Miller loop, timed so that its flush falls among the T STOREs of its pool
// pair. A STORE issued before the flush is still on its way through the linear lane and the column
// register when the page is released, and the waiting job is granted the page in the cycle after.
// The watch of the first column register only times the abort. The waiting job must complete with
// the model's status, and the pool write checker compares every pool write with the owner of its
// page in that cycle.
localparam longint TRANSPORT_CYCLES = 800_000;
localparam int unsigned TRANSPORT_GAP = 16;  // column STOREs further apart start a new burst
localparam int unsigned TRANSPORT_FIRST_BURST = 30;  // past bit 48 of the loop
localparam int unsigned TRANSPORT_ABORT_LEAD = 6;  // from the ABORT write to the flush

// Flush against the first STORE of the predicted burst in the column register. In the first run
// of this test the burst came 2 cycles before its prediction. A STORE sits in the register LIN_WB_LAT
// cycles after its issue, the burst is 6 STOREs long, and the waiting job is granted the page in
// the cycle after the flush. So a flush from 1 cycle before the burst to 3 cycles after its start
// leaves a STORE in the register while the page is free, and then more while it is granted.
localparam int TRANSPORT_AIM = -1;

// The first holder is granted while the pool is empty, so the holders hold page 0.
function automatic bit on_first_page(column_event_t store);
  return store.slot < hbv_pkg::POOL_BASE + hbv_pkg::PAGE_PAIRS;
endfunction

task automatic abort_in_transport(job_case_t holder, output longint called,
                                  output longint target);
  longint      bursts[$];
  longint      last = -1;
  int unsigned next = 0;
  called = -1;
  target = -1;
  column_stores.delete();
  column_watch = 1;

  while (called < 0 || cycle < called) begin
    @(posedge clk);
    for (; next < column_stores.size(); next++) begin
      if (!on_first_page(column_stores[next])) continue;
      if (last < 0 || column_stores[next].cycle - last > TRANSPORT_GAP) begin
        bursts.push_back(column_stores[next].cycle);
      end
      last = column_stores[next].cycle;
    end

    // Aim at the next burst once the last two gaps agree
    if (called < 0 && bursts.size() > TRANSPORT_FIRST_BURST && cycle - last > TRANSPORT_GAP) begin
      longint gap = bursts[$] - bursts[$-1];
      longint previous = bursts[$-1] - bursts[$-2];
      if (gap - previous <= 8 && previous - gap <= 8) begin
        target = bursts[$] + gap + longint'(TRANSPORT_AIM);
        called = target - longint'(TRANSPORT_ABORT_LEAD);
        if (called <= cycle) called = -1;
      end
    end
    if (!expected[holder.tag].pending) break;
  end
  check(called > 0, $sformatf("%s: %0d STORE bursts to its pool page before its completion",
                              holder.name, bursts.size()));
  abort(holder.tag);
endtask

task automatic test_abort_transport();
  job_case_t   filler;
  job_case_t   holder;
  job_case_t   waiter;
  longint      start;
  longint      called;
  longint      target;
  longint      waiter_granted;
  longint      on_free;
  longint      on_other;
  bit          found;
  int unsigned rounds = 0;
  bit          timeline = $test$plusargs("transport_timeline");

  load_cases("dv/tests/cases/top_abort_transport.cases", RESP_SLVERR);
  bring_up();
  test_watchdog(TRANSPORT_CYCLES, "the transport aborts");
  foreach (cases[i]) if (has_prefix(cases[i].name, "holder_")) rounds++;
  filler = cases[find_case("filler")];

  step("holder_0 takes the first pool page and the filler the other 15");
  holder = cases[find_case("holder_0")];
  start  = cycle;
  submit(find_case(holder.name), ST_ABORTED);
  wait_burst(first_message(holder), first_message(holder) + 64, 0, start, 300_000, found);
  check(found, $sformatf("%s was granted its page (first message read)", holder.name));
  submit(find_case(filler.name), ST_ABORTED);
  wait_burst(first_message(filler), first_message(filler) + 64, 0, start, 300_000, found);
  check(found, "the filler was granted its pages (first message read)");

  for (int unsigned k = 0; k < rounds; k++) begin
    holder = cases[find_case($sformatf("holder_%0d", k))];
    waiter = cases[find_case($sformatf("next_%0d", k))];
    step($sformatf("%s aborted at a STORE burst to its pool page, %s waiting", holder.name,
                   waiter.name));

    // The waiting job asks for its page while the holder runs its per-pair work
    wait_burst(first_message(holder), first_message(holder) + 64, 0, start, 400_000, found);
    check(found, $sformatf("%s was granted its page (first message read)", holder.name));
    submit(find_case(waiter.name));
    watch_key_checks(waiter, 300_000);
    wait_key_checks(waiter);

    on_free  = pool_stores_on_free;
    on_other = pool_stores_on_other;
    flush_events.delete();
    abort_in_transport(holder, called, target);
    check(first_read(first_message(waiter), start) < 0 && expected[waiter.tag].pending,
          $sformatf("%s waits for a page until %s is aborted", waiter.name, holder.name));

    // The waiting job takes the released page
    wait_burst(first_message(waiter), first_message(waiter) + 64, 0, called, 20_000, found);
    waiter_granted = first_read(first_message(waiter), called);
    check(found, $sformatf("%s read its first message after the abort", waiter.name));
    while (expected[holder.tag].pending && cycle - called < 20_000) wait_cycles(16);
    check(!expected[holder.tag].pending, $sformatf("%s completed after its abort", holder.name));
    column_watch = 0;
    $display("%s: flush aimed at %0d, %0d pool STOREs dropped on the free page, %0d on the page of the next job",
             holder.name, target - start, pool_stores_on_free - on_free,
             pool_stores_on_other - on_other);
    if (timeline) begin
      foreach (flush_events[i]) begin
        $display("  flush of context %0d at %0d, ABORT written at %0d", flush_events[i].ctx,
                 flush_events[i].cycle - start, called - start);
      end
      foreach (column_stores[i]) begin
        if (on_first_page(column_stores[i]) && column_stores[i].cycle >= target - 40) begin
          $display("  column STORE of context %0d to slot %0d at %0d", column_stores[i].ctx,
                   column_stores[i].slot, column_stores[i].cycle - start);
        end
      end
    end

    // The next holder asks while this waiting job runs, and the filler ends after the last round
    start = cycle;
    if (k + 1 < rounds) submit(find_case($sformatf("holder_%0d", k + 1)), ST_ABORTED);
    else abort(filler.tag);
    while (expected[waiter.tag].pending && cycle - start < 600_000) wait_cycles(64);
    check(!expected[waiter.tag].pending, $sformatf("%s completed", waiter.name));
    $display("%s: %s, granted %0d cycles after the ABORT write, completion %0d cycles after the grant",
             waiter.name, status_name(expected[waiter.tag].completed_status),
             waiter_granted - called, expected[waiter.tag].cpl_aw_cycle - waiter_granted);
  end
  wait_all(100_000);
  expect_no_error("page holders aborted with their STOREs in transport");
endtask
