  // DRBG REGISTERS
  localparam logic [11:0] REG_DRBG_SEED0 = 12'h100;
  localparam logic [11:0] REG_DRBG_CTRL = 12'h130;
  localparam logic [11:0] REG_DRBG_STATUS = 12'h134;
  localparam logic [11:0] REG_DRBG_INTERVAL = 12'h138;

  localparam int unsigned DRBG_INSTANTIATE = 1;
  localparam int unsigned DRBG_RESEED = 2;
  localparam int unsigned DRBG_UNINSTANTIATE = 3;

  localparam int unsigned DRBG_STATUS_INSTANTIATED = 0;
  localparam int unsigned DRBG_STATUS_BUSY = 1;
  localparam int unsigned DRBG_STATUS_RESEED_REQUIRED = 2;
  localparam int unsigned DRBG_STATUS_SELFTEST_FAILED = 3;
  localparam int unsigned DRBG_STATUS_SEED_WRITTEN = 16;

  localparam int unsigned STICKY_DRBG_REFUSED = 7;
  localparam int unsigned EV_DRBG_REFUSED = 8;
  localparam int unsigned EV_DRBG_RESEED_REQUIRED = 9;
  localparam int unsigned EV_DRBG_SELFTEST_FAILED = 10;
  localparam int unsigned ST_NO_SEED = 12;

  // INSTANTIATE with self-test about 2,700 cycles, RESEED about 900, plus a generate call in
  // progress and the register round trips
  localparam longint DRBG_COMMAND_LIMIT = 20_000;
  localparam int unsigned DRBG_SEED_WORDS = 12;

  // SEED MIRROR
  // The testbench keeps its own copy of the seed words as written. An accepted command takes
  // the copy onto the command queue, which the scalar checker pops at each command that takes
  // effect, so its expected stream never depends on what the design latched.
  logic [31:0] drbg_seed_words[DRBG_SEED_WORDS];
  logic [DRBG_SEED_WORDS-1:0] drbg_seed_written = '0;
  int unsigned drbg_command_ops[$];
  logic [32*DRBG_SEED_WORDS-1:0] drbg_command_seeds[$];
  bit drbg_last_accepted = 0;
  logic [31:0] drbg_interval = '1;
  longint drbg_interval_cycle = 0;  // of the last write of DRBG_INTERVAL

  always @(negedge rst_n) begin
    drbg_seed_written = '0;
    drbg_command_ops.delete();
    drbg_command_seeds.delete();
    drbg_interval = '1;
  end

  // Byte k goes to byte k mod 4 of word first + k / 4
  task automatic drbg_write_seed_bytes(byte unsigned seed[], int unsigned first = 0);
    int unsigned words = (seed.size() + 3) / 4;
    for (int unsigned w = 0; w < words; w++) begin
      logic [31:0] word = '0;
      for (int unsigned b = 0; b < 4; b++) begin
        if (4 * w + b < seed.size()) word[8*b+:8] = seed[4*w+b];
      end
      host.write(REG_DRBG_SEED0 + 12'(4 * (first + w)), word);
      drbg_seed_words[first+w] = word;
      drbg_seed_written[first+w] = 1'b1;
    end
  endtask

  // A string cannot hold a zero byte, so seeds with one go through drbg_write_seed_bytes
  task automatic drbg_write_seed(string seed, int unsigned first = 0);
    byte unsigned bytes[] = new[seed.len()];
    foreach (bytes[k]) bytes[k] = seed[k];
    drbg_write_seed_bytes(bytes, first);
  endtask

  task automatic drbg_set_interval(logic [31:0] interval);
    host.write(REG_DRBG_INTERVAL, interval);
    if (interval != 0) drbg_interval = interval;
    drbg_interval_cycle = cycle;
  endtask

  task automatic drbg_status(output logic [31:0] status);
    host.read(REG_DRBG_STATUS, status);
  endtask

  // Write DRBG_CTRL and learn from STICKY.DRBG_REFUSED whether the command was taken. The bit is
  // cleared first, so a test that checks it must do so before the next command. The command is
  // queued for the scalar checker before the write, because an UNINSTANTIATE takes effect before
  // the STICKY read returns, and a refused one is taken off again.
  function automatic void drbg_queue(int unsigned command);
    logic [32*DRBG_SEED_WORDS-1:0] seed = '0;
    for (int unsigned w = 0; w < DRBG_SEED_WORDS; w++) begin
      if (drbg_seed_written[w]) seed[32*w+:32] = drbg_seed_words[w];
    end
    drbg_command_ops.push_back(command);
    drbg_command_seeds.push_back(seed);
  endfunction

  task automatic drbg_command(int unsigned command);
    logic [31:0] sticky;
    host.write(REG_STICKY, 32'h1 << STICKY_DRBG_REFUSED);
    if (command != 0) drbg_queue(command);
    host.write(REG_DRBG_CTRL, command);
    host.read(REG_STICKY, sticky);
    drbg_last_accepted = command != 0 && !sticky[STICKY_DRBG_REFUSED];
    if (drbg_last_accepted) begin
      drbg_seed_written = '0;
    end else if (command != 0) begin
      void'(drbg_command_ops.pop_back());
      void'(drbg_command_seeds.pop_back());
    end
  endtask

  task automatic drbg_wait_idle(string what, longint limit = DRBG_COMMAND_LIMIT);
    logic   [31:0] status;
    longint        start = cycle;
    do drbg_status(status); while (status[DRBG_STATUS_BUSY] && cycle - start < limit);
    check(!status[DRBG_STATUS_BUSY], $sformatf(
          "%s: DRBG busy for %0d cycles (status %h)", what, limit, status));
  endtask

  task automatic drbg_instantiate(string entropy, string nonce);
    logic [31:0] status;
    check(entropy.len() == 32 && nonce.len() == 16, "DRBG seed of 32 and 16 bytes");
    drbg_write_seed({entropy, nonce});
    drbg_command(DRBG_INSTANTIATE);
    check(drbg_last_accepted, "INSTANTIATE accepted");
    drbg_wait_idle("INSTANTIATE");
    drbg_status(status);
    check(status[DRBG_STATUS_INSTANTIATED] && !status[DRBG_STATUS_SELFTEST_FAILED], $sformatf(
          "INSTANTIATE: DRBG_STATUS %h", status));
  endtask

  task automatic drbg_reseed(string entropy);
    logic [31:0] status;
    check(entropy.len() == 32, "DRBG entropy input of 32 bytes");
    drbg_write_seed(entropy);
    drbg_command(DRBG_RESEED);
    check(drbg_last_accepted, "RESEED accepted");
    drbg_wait_idle("RESEED");
    drbg_status(status);
    check(status[DRBG_STATUS_INSTANTIATED] && !status[DRBG_STATUS_RESEED_REQUIRED], $sformatf(
          "RESEED: DRBG_STATUS %h", status));
  endtask

  task automatic drbg_uninstantiate();
    logic [31:0] status;
    drbg_command(DRBG_UNINSTANTIATE);
    check(drbg_last_accepted, "UNINSTANTIATE accepted");
    drbg_wait_idle("UNINSTANTIATE");
    drbg_status(status);
    check(!status[DRBG_STATUS_INSTANTIATED], $sformatf("UNINSTANTIATE: DRBG_STATUS %h", status));
  endtask
