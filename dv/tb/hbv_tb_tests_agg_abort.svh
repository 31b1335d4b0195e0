// VERIFY_AGG ABORTED IN ITS MULTI-PAIRING WHILE ANOTHER WAITS FOR ITS PAGE
// A blocker of 114 records holds 15 pool pages for the whole chain, so each link of two records
// holds the 16th page and the next link waits for it. Link 0 runs to completion and times the
// span from the end of its hashing to its completion write. The end of a link's hashing is taken
// as its second message read plus the gap between its two message reads, because the second
// record is read once the first pair is stored. Each aborted link is aborted at its share of that
// span. The blocker is aborted once the last link holds the page, and a job that needs all 16
// pages waits for the last link and fails on its first message once granted.
localparam longint ABORT_AGG_WAIT_CYCLES = 1_900_000;
localparam longint AGG_WAIT_GRANT_CYCLES = 200_000;  // keys checked and pages granted
localparam longint AGG_WAIT_LINK_CYCLES = 400_000;  // a link of two records from its grant
localparam longint AGG_WAIT_RELEASE_CYCLES = 20_000;  // abort or completion to the next grant

function automatic logic [63:0] record_message(job_case_t job, int unsigned record);
  return mem_address(job.key_addr + 64'(32 * record + 8));
endfunction

task automatic wait_read(logic [63:0] addr, longint after, longint limit, output longint read);
  longint start = cycle;
  read = first_read(addr, after);
  while (read < 0 && cycle - start < limit) begin
    wait_cycles(16);
    read = first_read(addr, after);
  end
endtask

task automatic wait_completion(job_case_t job, longint limit);
  longint start = cycle;
  while (expected[job.tag].pending && cycle - start < limit) wait_cycles(16);
  check(!expected[job.tag].pending, $sformatf("%s completed within %0d cycles", job.name, limit));
endtask

task automatic test_abort_agg_wait();
  job_case_t blocker;
  job_case_t full;
  job_case_t holder;
  job_case_t waiter;
  job_case_t links[$];
  longint    start;
  longint    granted;
  longint    second;
  longint    hashed;
  longint    ended;
  longint    waiter_posted;
  longint    waiter_granted;
  longint    span = -1;

  load_cases("dv/tests/cases/top_abort_agg_wait.cases", RESP_SLVERR);
  bring_up();
  test_watchdog(ABORT_AGG_WAIT_CYCLES, "the multi-pairing aborts");
  blocker = cases[find_case("blocker")];
  full = cases[find_case("full")];
  foreach (cases[i]) if (cases[i].name.substr(0, 4) == "link_") links.push_back(cases[i]);

  step("blocker takes 15 pages and link_0 the 16th");
  start = cycle;
  post(find_case(blocker.name), ST_ABORTED);
  post(find_case(links[0].name));
  doorbell();
  wait_read(first_message(blocker), start, AGG_WAIT_GRANT_CYCLES, granted);
  check(granted > 0, "blocker was granted its pages (first message read)");
  $display("blocker: granted at %0d", granted - start);
  wait_read(first_message(links[0]), start, AGG_WAIT_GRANT_CYCLES, granted);
  check(granted > 0, "link_0 was granted its page (first message read)");

  foreach (links[k]) begin
    holder = links[k];
    check(expected[blocker.tag].pending, $sformatf("blocker holds 15 pages once %s is granted",
                                                   holder.name));

    // The next job asks for pages once the holder has its page. The job that needs all 16
    // follows the last link, once the blocker is gone.
    if (k + 1 < links.size()) begin
      waiter = links[k+1];
    end else begin
      waiter = full;
      ended = cycle;
      abort(blocker.tag);
      wait_completion(blocker, AGG_WAIT_RELEASE_CYCLES);
      check(expected[blocker.tag].cpl_aw_cycle > ended, "blocker completed after its abort");
    end
    step($sformatf("%s holds the page, %s waits for it", holder.name, waiter.name));
    waiter_posted = cycle;
    submit(find_case(waiter.name), waiter.has_abort ? ST_ABORTED : ST_FROM_CASE);
    watch_key_checks(waiter, AGG_WAIT_GRANT_CYCLES);

    wait_read(record_message(holder, 1), granted, AGG_WAIT_LINK_CYCLES, second);
    check(second > 0, $sformatf("%s read its second message", holder.name));
    hashed = second + (second - granted);

    if (holder.has_abort) begin
      longint due = hashed + span * longint'(holder.abort_delay) / 100;
      check(span > 0 && due > cycle, $sformatf("%s: abort due at %0d, now %0d", holder.name,
                                               due - start, cycle - start));
      while (cycle < due) @(posedge clk);
    end
    wait_key_checks(waiter);
    check(expected[holder.tag].pending && first_read(first_message(waiter), waiter_posted) < 0,
          $sformatf("%s waits while %s holds the page", waiter.name, holder.name));

    if (holder.has_abort) begin
      ended = cycle;
      abort(holder.tag);
      wait_completion(holder, AGG_WAIT_RELEASE_CYCLES);
      check(expected[holder.tag].cpl_aw_cycle > ended, $sformatf(
            "%s: completion at %0d, abort at %0d", holder.name,
            expected[holder.tag].cpl_aw_cycle - start, ended - start));
    end else begin
      wait_completion(holder, AGG_WAIT_LINK_CYCLES);
      ended = expected[holder.tag].cpl_aw_cycle;
      if (k == 0) span = ended - hashed;
    end

    // The waiter takes the page that the holder released
    wait_read(first_message(waiter), waiter_posted, AGG_WAIT_RELEASE_CYCLES, waiter_granted);
    check(waiter_granted > ended, $sformatf("%s read its first message at %0d, %s ended at %0d",
                                            waiter.name, waiter_granted - start, holder.name,
                                            ended - start));
    $display("%s: %s, granted at %0d, second message %0d later, completion at %0d", holder.name,
             status_name(expected[holder.tag].completed_status), granted - start, second - granted,
             expected[holder.tag].cpl_aw_cycle - start);
    if (holder.has_abort) begin
      $display("  abort %0d cycles after the estimated end of hashing, %0d%% of the %0d-cycle span of link_0",
               ended - hashed, holder.abort_delay, span);
    end else begin
      $display("  completion %0d cycles after the estimated end of hashing", ended - hashed);
    end
    $display("%s: granted %0d cycles after %s ended", waiter.name, waiter_granted - ended,
             holder.name);
    granted = waiter_granted;
  end

  wait_all(AGG_WAIT_RELEASE_CYCLES);
  $display("blocker: %s at %0d, full: %s at %0d, %0d cycles in all",
           status_name(expected[blocker.tag].completed_status),
           expected[blocker.tag].cpl_aw_cycle - start,
           status_name(expected[full.tag].completed_status), expected[full.tag].cpl_aw_cycle - start,
           last_completion_cycle - start);
  expect_no_error("aborts in the multi-pairing of a page holder");
endtask

initial begin
  wait (test_go);
  if (test_name == "abort_agg_wait") begin
    test_abort_agg_wait();
    end_test();
  end
end
