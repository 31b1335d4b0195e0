// Submission ring fetch and completion ring write for the host rings.
module hbv_csr_ring #(
    parameter type rd_req_t  = hbv_pkg::hbv_rd_req_t,
    parameter type rd_beat_t = hbv_pkg::hbv_rd_beat_t,
    parameter type wr_req_t  = hbv_pkg::hbv_wr_req_t,
    parameter type wr_beat_t = hbv_pkg::hbv_wr_beat_t,
    parameter type wr_rsp_t  = hbv_pkg::hbv_wr_rsp_t,
    parameter type desc_t    = hbv_pkg::hbv_desc_t,
    parameter type cpl_t     = hbv_pkg::hbv_cpl_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                           enable_i,
    input  logic [hbv_pkg::AXI_ADDR_W-1:6] sq_base_i,
    input  logic [hbv_pkg::RING_IDX_W-1:0] sq_tail_i,
    output logic [hbv_pkg::RING_IDX_W-1:0] sq_head_o,
    output logic                           sq_stopped_o,
    input  logic                           sq_restart_i,
    input  logic [hbv_pkg::AXI_ADDR_W-1:4] cq_base_i,
    input  logic [hbv_pkg::RING_IDX_W-1:0] cq_head_i,
    output logic [hbv_pkg::RING_IDX_W-1:0] cq_tail_o,
    output logic                           cq_stopped_o,
    input  logic                           cq_restart_i,
    output logic                           idle_o,

    output logic fetch_error_o,
    output logic write_error_o,
    output logic cpl_written_o,

    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,

    // Ring transfers carry no job, so their context fields are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     rd_beat_valid_i,
    input  rd_beat_t rd_beat_i,
    output logic     rd_credit_o,

    output logic    wr_req_valid_o,
    input  logic    wr_req_ready_i,
    output wr_req_t wr_req_o,

    output logic     wr_beat_valid_o,
    input  logic     wr_beat_ready_i,
    output wr_beat_t wr_beat_o,

    input logic    wr_rsp_valid_i,
    input wr_rsp_t wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                            head_valid_o,     // first beat of the entry in desc_o
    output logic                            desc_valid_o,
    input  logic                            desc_ready_i,
    output logic                            desc_drop_o,      // entry ended with no descriptor
    output desc_t                           desc_o,
    output logic  [hbv_pkg::RING_IDX_W-1:0] desc_index_o,
    input  logic                            stage_busy_i,     // admission holds a descriptor
    input  logic                            head_rejected_i,

    input  logic cpl_valid_i,
    output logic cpl_ready_o,
    input  cpl_t cpl_i
);

  import hbv_pkg::*;

  localparam int unsigned DescBeats = DESC_BYTES / AXI_STRB_W;

  // DESCRIPTOR FETCH
  // An entry is fetched only while admission holds no descriptor, so one entry at a time is read
  // or waits in admission. Its four beats always fit the eight credits, so every credit is
  // returned as its beat is stored.
  logic                    fetch_busy_q;
  logic [             1:0] fetch_beat_q;
  logic                    fetch_err_q;
  logic                    head_sent_q;  // beat 0 went to admission
  logic                    fetch_start;
  logic                    beat_err;
  logic                    entry_rejected;
  logic [DESC_BYTES*8-1:0] desc_data_q;

  assign fetch_start = enable_i && !sq_stopped_o && (sq_head_o != sq_tail_i) && !fetch_busy_q &&
      !desc_valid_o && !stage_busy_i;
  assign beat_err = fetch_err_q || rd_beat_i.err;
  assign entry_rejected = head_sent_q && head_rejected_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q   <= 1'b0;
      fetch_beat_q   <= '0;
      fetch_err_q    <= 1'b0;
      head_sent_q    <= 1'b0;
      rd_req_valid_o <= 1'b0;
      rd_credit_o    <= 1'b0;
      head_valid_o   <= 1'b0;
      desc_valid_o   <= 1'b0;
      desc_drop_o    <= 1'b0;
      desc_index_o   <= '0;
      sq_head_o      <= '0;
      sq_stopped_o   <= 1'b0;
      fetch_error_o  <= 1'b0;
    end else begin
      rd_credit_o   <= rd_beat_valid_i;
      fetch_error_o <= 1'b0;
      head_valid_o  <= 1'b0;
      desc_drop_o   <= 1'b0;
      // A restart is taken ahead of an error response in the same cycle, which stops the queue.
      if (sq_restart_i) sq_stopped_o <= 1'b0;
      if (fetch_start) begin
        fetch_busy_q   <= 1'b1;
        rd_req_valid_o <= 1'b1;
        desc_index_o   <= sq_head_o;
      end else if (rd_req_ready_i) begin
        rd_req_valid_o <= 1'b0;
      end

      // first beat to admission
      if (rd_beat_valid_i && fetch_beat_q == '0 && !rd_beat_i.err) begin
        head_valid_o <= 1'b1;
        head_sent_q  <= 1'b1;
      end

      // last beat
      // An entry whose head admission rejected keeps that one completion, so SQ_HEAD passes it
      // even when a later beat fails. An error on the entry of a passed head discards that head.
      if (rd_beat_valid_i) begin
        fetch_beat_q <= fetch_beat_q + 1'b1;
        fetch_err_q  <= beat_err;
        if (rd_beat_i.last) begin
          fetch_busy_q <= 1'b0;
          fetch_beat_q <= '0;
          fetch_err_q  <= 1'b0;
          head_sent_q  <= 1'b0;
          if (beat_err) begin
            sq_stopped_o  <= 1'b1;
            fetch_error_o <= 1'b1;
          end
          if (!beat_err || entry_rejected) sq_head_o <= sq_head_o + 1'b1;
          if (head_sent_q && (beat_err || head_rejected_i)) desc_drop_o <= 1'b1;
          else if (head_sent_q) desc_valid_o <= 1'b1;
        end
      end
      if (desc_valid_o && desc_ready_i) desc_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_start) begin
      rd_req_o        <= '0;
      rd_req_o.client <= CLIENT_RING;
      rd_req_o.addr   <= {sq_base_i + (AXI_ADDR_W - 6)'(sq_head_o), 6'h00};
      rd_req_o.len    <= MSG_LEN_W'(DESC_BYTES);
    end
    if (rd_beat_valid_i) begin
      for (int unsigned i = 0; i < DescBeats; i++) begin
        if (fetch_beat_q == 2'(i)) desc_data_q[i*AXI_DATA_W+:AXI_DATA_W] <= rd_beat_i.data;
      end
    end
  end

  assign desc_o = desc_t'(desc_data_q);

  // COMPLETION WRITE
  // The entry stays held until its write response is OKAY, so a restart writes it again at the
  // same index.
  typedef enum logic [1:0] {
    CplIdle,
    CplRequest,
    CplBeat,
    CplResponse
  } cpl_state_e;

  cpl_state_e                  cpl_state_q;
  logic                        cpl_held_q;
  cpl_t                        cpl_q;
  logic       [AXI_ADDR_W-1:4] cpl_addr_q;
  logic                        cq_full;

  assign cq_full     = (cq_tail_o + 1'b1) == cq_head_i;
  assign cpl_ready_o = !cpl_held_q && !cq_stopped_o && !cq_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q   <= CplIdle;
      cpl_held_q    <= 1'b0;
      cq_tail_o     <= '0;
      cq_stopped_o  <= 1'b0;
      write_error_o <= 1'b0;
      cpl_written_o <= 1'b0;
    end else begin
      write_error_o <= 1'b0;
      cpl_written_o <= 1'b0;
      // A restart is taken ahead of an error response in the same cycle, which stops the queue.
      if (cq_restart_i) cq_stopped_o <= 1'b0;
      case (cpl_state_q)
        CplIdle: begin
          if (cpl_valid_i && cpl_ready_o) begin
            cpl_held_q  <= 1'b1;
            cpl_state_q <= CplRequest;
          end else if (cpl_held_q && cq_restart_i && cq_stopped_o) begin
            cpl_state_q <= CplRequest;
          end
        end
        CplRequest: if (wr_req_ready_i) cpl_state_q <= CplBeat;
        CplBeat:    if (wr_beat_ready_i) cpl_state_q <= CplResponse;
        CplResponse: begin
          if (wr_rsp_valid_i) begin
            cpl_state_q <= CplIdle;
            if (wr_rsp_i.err) begin
              cq_stopped_o  <= 1'b1;
              write_error_o <= 1'b1;
            end else begin
              cpl_held_q    <= 1'b0;
              cq_tail_o     <= cq_tail_o + 1'b1;
              cpl_written_o <= 1'b1;
            end
          end
        end
        default:    cpl_state_q <= CplIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_i && cpl_ready_o) cpl_q <= cpl_i;
    if (cpl_state_q == CplIdle) cpl_addr_q <= cq_base_i + (AXI_ADDR_W - 4)'(cq_tail_o);
  end

  always_comb begin
    wr_req_o        = '0;
    wr_req_o.client = CLIENT_RING;
    wr_req_o.addr   = {cpl_addr_q, 4'h0};
    wr_req_o.len    = MSG_LEN_W'(CPL_BYTES);
    wr_beat_o       = '0;
    wr_beat_o.data  = AXI_DATA_W'(cpl_q);
    wr_beat_o.last  = 1'b1;
  end

  assign wr_req_valid_o = cpl_state_q == CplRequest;
  assign wr_beat_valid_o = cpl_state_q == CplBeat;

  assign idle_o = !fetch_busy_q && !desc_valid_o && !desc_drop_o && (cpl_state_q == CplIdle) &&
      !cpl_held_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_valid_i |-> fetch_busy_q && !rd_req_valid_o);
  a_beat_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_valid_i |-> rd_beat_i.bytes == 5'd16);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_i |-> cpl_state_q == CplResponse);
  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
      desc_o
  ) && $stable(
      desc_index_o
  ));
  a_head_before_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_valid_i && rd_beat_i.last |-> fetch_beat_q == 2'(DescBeats - 1) && !head_valid_o);
  a_fetch_behind_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_start |-> !head_valid_o && !desc_drop_o);
  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_wr_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(
      wr_beat_o
  ));
`endif

endmodule
