// VERIFY_BATCH
// Seeds of the case files' model runs
localparam string BATCH_ENTROPY = "Hodder-BLS batch scalar entropy!";
localparam string BATCH_NONCE = "batch nonce 0001";
localparam string ORDER_3_ENTROPY = "Hodder-BLS order-3 key entropy F";
localparam string OTHER_ENTROPY = "Hodder-BLS order-3 key entropy A";

localparam int unsigned BATCH_RECORD_BYTES = 32;

longint batch_calls_expected = 0;

// The default build checks every generate call, and a batch test without the checker fails
function automatic void batch_checker_present();
`ifndef HBV_TB_SCALAR_CHECKER
  check(0, "scalar checker not compiled in, VERIFY_BATCH tests need it");
`endif
endfunction

function automatic void batch_checker_finish(string what);
`ifdef HBV_TB_SCALAR_CHECKER
  scalar_checker.finish();
  check(scalar_checker.calls == batch_calls_expected, $sformatf(
        "%s: %0d generate calls, expected %0d", what, scalar_checker.calls, batch_calls_expected));
`else
  check(0, $sformatf("%s: no scalar checker", what));
`endif
endfunction

// A job that runs every record draws one scalar for each
function automatic void batch_submitted(int unsigned index);
  job_case_t job = cases[index];
  if (job.opcode == OPC_VERIFY_BATCH && job.status inside {ST_OK, ST_INVALID}) begin
    batch_calls_expected += longint'(job.count);
  end
endfunction

task automatic batch_submit(string name);
  int unsigned index = find_case(name);
  batch_submitted(index);
  submit(index);
endtask

function automatic logic [63:0] batch_record_field(int unsigned index, int unsigned record,
                                                   int unsigned offset);
  logic [63:0] value = '0;
  logic [63:0] addr = cases[index].key_addr + 64'(BATCH_RECORD_BYTES * record + offset);
  for (int unsigned k = 0; k < 8; k++) value[8*k+:8] = mem_peek(addr + 64'(k));
  return value;
endfunction

// Valid batches of 1 to 16 records, one bad signature at the first, a middle and the last record,
// and signatures shifted by D and -D, whose sum VERIFY_AGG accepts. With +batch_short the valid
// batches of 8 and 16 records are left out, which take 24 of the 44 scalars and set the run time.
task automatic test_batch();
  bit short_batch = $test$plusargs("batch_short");

  batch_checker_present();
  load_cases("dv/tests/cases/top_batch_verify.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  step(short_batch ? "batches of 1 and 2 records, bad signatures and the cancelling pair in flight together" :
       "valid batches, bad signatures and the cancelling pair in flight together");
  foreach (cases[i]) begin
    if (short_batch && cases[i].name inside {"ok_8", "ok_16_affine"}) continue;
    batch_submitted(unsigned'(i));
    post(unsigned'(i));
  end
  doorbell();
  wait_all();
  expect_no_error("VERIFY_BATCH");
  batch_checker_finish("VERIFY_BATCH");
endtask

// Each status of a signature, a key and a record at the first and the last of three records
task automatic test_batch_rejections();
  string late[$];
  batch_checker_present();
  load_cases("dv/tests/cases/top_batch_rejections.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  step("rejections in flight together");
  foreach (cases[i]) begin
    if (cases[i].name.substr(0, 20) == "sig_second_read_error") late.push_back(cases[i].name);
    else post(unsigned'(i));
  end
  doorbell();
  wait_all();

  // The error window opens once the first reading of the signature has passed its last beat
  foreach (late[n]) begin
    int unsigned index = find_case(late[n]);
    int unsigned record = late[n].substr(22, late[n].len() - 1) == "first" ? 0 : cases[index].count - 1;
    logic [63:0] sig_addr = batch_record_field(index, record, 24);
    longint start;
    step($sformatf("%s: signature of record %0d fails its second reading", late[n], record));
    forget_reads(sig_addr, 96);
    submit(index);
    start = cycle;
    while (!read_cycle_of.exists(sig_addr + 64'd80) && cycle - start < batch_budget()) @(posedge clk);
    check(read_cycle_of.exists(sig_addr + 64'd80), $sformatf(
          "%s: first reading of the signature not seen", late[n]));
    add_error(sig_addr + 64'd64, BEAT_BYTES, RESP_SLVERR, 0);
    wait_all();
  end
  expect_no_error("VERIFY_BATCH rejections");
`ifdef HBV_TB_SCALAR_CHECKER
  scalar_checker.finish();
`endif
endtask

// NO_SEED before INSTANTIATE and after UNINSTANTIATE, and a trusted key of order 3 as the first
// job after each of two INSTANTIATEs: its scalar is a multiple of 3 after the first
task automatic test_batch_seed();
  logic [31:0] status;
  batch_checker_present();
  load_cases("dv/tests/cases/top_batch_seed.cases", RESP_SLVERR);
  bring_up();
  drbg_status(status);
  check(status == 0, $sformatf("DRBG_STATUS after reset reads %h", status));

  step("VERIFY_BATCH before any INSTANTIATE");
  batch_submit("unseeded_bad_dst");
  batch_submit("unseeded");
  wait_all();

  step("trusted key of order 3, first scalar a multiple of 3");
  drbg_instantiate(ORDER_3_ENTROPY, BATCH_NONCE);
  batch_calls_expected++;
  batch_submit("order_3_key_divides");
  wait_all();

  step("trusted key of order 3, first scalar not a multiple of 3");
  drbg_instantiate(OTHER_ENTROPY, BATCH_NONCE);
  batch_submit("order_3_key");
  wait_all();

  step("VERIFY_BATCH before and after UNINSTANTIATE");
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  batch_submit("seeded");
  wait_all();
  drbg_uninstantiate();
  batch_submit("unseeded_after_uninstantiate");
  wait_all();
  drbg_status(status);
  check(status == 0, $sformatf("DRBG_STATUS after UNINSTANTIATE reads %h", status));
  expect_no_error("NO_SEED and the order-3 key");
  batch_checker_finish("NO_SEED and the order-3 key");
endtask

// Builds without the DRBG: its registers read 0 and ignore writes, and VERIFY_BATCH is refused
task automatic test_batch_absent();
  logic [31:0] data;
  load_cases(has_pairing ? "dv/tests/cases/top_batch_no_g1.cases"
                         : "dv/tests/cases/top_batch_no_pairing.cases", RESP_SLVERR);
  read_build();
  for (int unsigned w = 0; w < DRBG_SEED_WORDS; w++) begin
    host.write(REG_DRBG_SEED0 + 12'(4 * w), 32'h5A5A_0000 + w);
  end
  host.write(REG_DRBG_INTERVAL, 32'd5);
  host.write(REG_DRBG_CTRL, DRBG_INSTANTIATE);
  for (logic [11:0] addr = REG_DRBG_SEED0; addr <= REG_DRBG_INTERVAL; addr += 12'd4) begin
    host.expect_reg(addr, 32'h0, '1, "build without the DRBG:");
  end
  host.expect_reg(REG_STICKY, 32'h0, 32'h1 << STICKY_DRBG_REFUSED, "build without the DRBG:");
  expect_no_error("DRBG register writes");
  bring_up();
  foreach (cases[i]) post(unsigned'(i));
  doorbell();
  wait_all();
  expect_no_error("VERIFY_BATCH refused");
endtask

// One batch of 127 records with compressed keys, +case=ok_127 or invalid_127
task automatic test_batch_127();
  string name;
  if (!$value$plusargs("case=%s", name)) name = "ok_127";
  batch_checker_present();
  load_cases("dv/tests/cases/top_batch_127.cases", RESP_SLVERR);
  bring_up();
  drbg_instantiate(BATCH_ENTROPY, BATCH_NONCE);
  batch_submit(name);
  wait_all();
  expect_no_error($sformatf("VERIFY_BATCH of 127 records (%s)", name));
  batch_checker_finish($sformatf("VERIFY_BATCH of 127 records (%s)", name));
endtask
