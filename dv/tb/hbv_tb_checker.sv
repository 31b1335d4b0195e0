module hbv_tb_checker
  import hbv_tb_pkg::*;
(
    input logic clk_i
);

  function automatic bit in_cq_ring(logic [63:0] addr);
    return addr >= cq_base && addr < cq_base + 64'(RING_ENTRIES * CPL_BYTES);
  endfunction

  // Result bytes of an OK job must all be acknowledged before the completion's address
  // handshake, and a failed job may only have touched its result when a write of it failed.
  function automatic void check_result(int unsigned tag, int unsigned status, longint cpl_aw);
    job_case_t   c = cases[expected[tag].case_index];
    int unsigned length = result_bytes(c.opcode);
    int unsigned touched = 0;
    int unsigned late = 0;
    int unsigned wrong = 0;
    for (int unsigned i = 0; i < RESULT_BYTES; i++) begin
      logic [63:0] addr = c.out_addr + 64'(i);
      if (aw_cycle_of.exists(addr)) begin
        touched++;
        if (ack_cycle_of[addr] < 0 || ack_cycle_of[addr] >= cpl_aw) late++;
      end
      if (status == ST_OK && c.has_result && i < length && mem_peek(addr) != c.result[i]) wrong++;
    end
    if (status == ST_OK && c.has_result) begin
      check(touched == length && wrong == 0, $sformatf(
            "tag %0d (%s): %0d bytes written from the result address, expected %0d, %0d differ from the model",
            tag,
            c.name,
            touched,
            length,
            wrong
            ));
      check(late == 0, $sformatf(
            "tag %0d (%s): completion written before %0d result bytes were acknowledged",
            tag,
            c.name,
            late
            ));
    end else if (status == ST_BUS_ERROR && c.write_error) begin
      check(late == 0, $sformatf(
            "tag %0d (%s): completion written before the result write error was known", tag, c.name
            ));
    end else begin
      check(touched == 0, $sformatf(
            "tag %0d (%s) completed %s but wrote %0d result bytes",
            tag,
            c.name,
            status_name(
                status
            ),
            touched
            ));
    end
  endfunction

  bit job_cycles_shown;  // per-job cycles, for budget measurements

  initial job_cycles_shown = $test$plusargs("job_cycles");

  function automatic void completion(write_record_t w);
    logic [7:0] entry[CPL_BYTES];
    int unsigned index;
    int unsigned tag;
    int unsigned status;
    bit zeros = 1;
    for (int unsigned i = 0; i < CPL_BYTES; i++) entry[i] = mem_peek(w.addr + 64'(i));
    index = 32'((w.addr - cq_base) / 64'(CPL_BYTES));
    tag = 32'(entry[0]);
    status = 32'(entry[1]);
    for (int unsigned i = 2; i < CPL_BYTES; i++) if (i != 4 && entry[i] != 0) zeros = 0;
    check(w.bytes == CPL_BYTES && w.addr[3:0] == 0, $sformatf(
          "completion write at %h of %0d bytes", w.addr, w.bytes));
    check(index == cq_next, $sformatf(
          "completion written to entry %0d, expected %0d", index, cq_next));
    check(zeros, $sformatf("completion entry %0d has nonzero reserved bytes", index));
    cq_next = (index + 1) % RING_ENTRIES;
    completions_seen++;
    completion_log.push_back('{tag: tag, ring_index: 32'(entry[4]), status: status, aw_cycle: w.aw_cycle});
    select_sharer(tag, 32'(entry[4]), status);
    if (!expected[tag].pending) begin
      check(0, $sformatf(
            "completion for tag %0d that has no job in flight (status %s)", tag, status_name(status)
            ));
      return;
    end
    expected[tag].pending = 0;
    expected[tag].cpl_aw_cycle = w.aw_cycle;
    expected[tag].completed_status = status;
    check(status == expected[tag].status || status == expected[tag].alt_status, $sformatf(
          "tag %0d (%s): status %s, expected %s",
          tag,
          cases[expected[tag].case_index].name,
          status_name(
              status
          ),
          status_name(
              expected[tag].status
          )
          ));
    check(32'(entry[4]) == expected[tag].ring_index, $sformatf(
          "tag %0d: completion names ring index %0d, expected %0d",
          tag,
          entry[4],
          expected[tag].ring_index
          ));
    check_result(tag, status, w.aw_cycle);
    last_completion_cycle = w.b_cycle;
    if (job_cycles_shown) begin
      $display("[%0d] %s: %s, %0d cycles from posting", w.aw_cycle, cases[expected[tag].case_index].name,
               status_name(status), w.aw_cycle - expected[tag].submit_cycle);
    end
  endfunction

  // A completion write that fails is written again after RESTART, so only successful ones count
  always @(posedge clk_i) begin
    while (write_log.size() > 0) begin
      write_record_t record;
      record = write_log.pop_front();
      if (in_cq_ring(record.addr) && record.resp == RESP_OKAY) completion(record);
    end
  end

endmodule
