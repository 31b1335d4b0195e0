// Testbench watch on the DRBG's ports and fixed names, bound into hbv_drbg where the build has it.
package hbv_tb_drbg_watch_pkg;

  /* verilator lint_off PROCASSINIT */
  bit drbg_present = 0;
  longint drbg_requests = 0;
  longint drbg_responses = 0;
  longint drbg_failures = 0;
  longint drbg_calls = 0;
  longint drbg_stale_calls = 0;
  longint drbg_request_cycle = -1;
  longint drbg_response_cycle = -1;
  longint drbg_open_requests[$];
  longint drbg_latencies[$];  // request to response, in arrival order
  bit drbg_selftest_active = 0;
  bit drbg_hold_digest = 0;  // hold the digest at zero while the known-answer test runs
  bit drbg_digest_held = 0;
  /* verilator lint_on PROCASSINIT */

endpackage

// The force names hbv_drbg, so the watch is compiled only into the builds that have the unit.
`ifdef HBV_TB_DRBG_WATCH
module hbv_tb_drbg_watch
  import hbv_pkg::*;
  import hbv_tb_drbg_watch_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            req_valid_i,
    input logic            req_ready_o,
    input logic            rsp_valid_o,
    input hbv_scalar_rsp_t rsp_o,
    input logic            call_done,
    input logic            call_stale,
    input logic            selftest_active
);

  bit holding = 0;

  initial drbg_present = 1;

  // PORTS AND CALLS
  always @(posedge clk_i) begin
    drbg_selftest_active = selftest_active;
    if (!rst_ni) begin
      drbg_open_requests.delete();
    end else begin
      if (req_valid_i && req_ready_o) begin
        drbg_requests++;
        drbg_request_cycle = hbv_tb_pkg::cycle;
        drbg_open_requests.push_back(hbv_tb_pkg::cycle);
      end
      if (rsp_valid_o) begin
        drbg_responses++;
        drbg_response_cycle = hbv_tb_pkg::cycle;
        if (rsp_o.fail) drbg_failures++;
        if (drbg_open_requests.size() > 0) begin
          drbg_latencies.push_back(hbv_tb_pkg::cycle - drbg_open_requests.pop_front());
        end
      end
      if (call_done) begin
        drbg_calls++;
        if (call_stale) drbg_stale_calls++;
      end
    end
  end

  // SELF-TEST FAULT
  // The force names the unit by its module, which reaches the instance this watch is bound into.
  always @(posedge clk_i) begin
    if (drbg_hold_digest && selftest_active && !holding) begin
      force hbv_drbg.digest = '0;
      holding = 1;
      drbg_digest_held = 1;
    end else if (holding && !selftest_active) begin
      release hbv_drbg.digest;
      holding = 0;
    end
  end

endmodule

bind hbv_drbg hbv_tb_drbg_watch drbg_watch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready_o),
    .rsp_valid_o    (rsp_valid_o),
    .rsp_o          (rsp_o),
    .call_done      (call_done),
    .call_stale     (call_stale),
    .selftest_active(selftest_active)
);

`endif
