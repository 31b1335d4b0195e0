// Operand read sequencer of one lane, splitting a port conflict over two cycles.
module hbv_orf_read
  import hbv_pkg::*;
#(
    parameter type         payload_t   = logic,
    parameter int unsigned FwdSources  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // issue
    input logic                  issue_valid_i,
    input payload_t              issue_payload_i,
    input logic      [CTX_W-1:0] issue_ctx_i,
    input hbv_opnd_t             issue_src_a_i,
    input hbv_opnd_t             issue_src_b_i,
    input logic                  issue_use_a_i,
    input logic                  issue_use_b_i,

    // read ports, address in this cycle and data XPORT_RD_ADDR + 1 cycles later
    output logic [ORF_PORTS-1:0]                   port_re_o,
    output logic [ORF_PORTS-1:0][OPND_INDEX_W-1:0] port_index_o,
    output logic [    CTX_W-1:0]                   port_ctx_o,
    input  fp_t  [ORF_PORTS-1:0]                   port_rdata_i,

    // register writes not yet in the words read, newest first
    input logic [FwdSources-1:0]            fwd_valid_i,
    input logic [FwdSources-1:0][CTX_W-1:0] fwd_ctx_i,
    input logic [FwdSources-1:0][REG_W-1:0] fwd_reg_i,
    input fp_t  [FwdSources-1:0]            fwd_data_i,

    // lane request
    output logic     req_valid_o,
    output payload_t req_payload_o,
    output fp_t      req_a_o,
    output fp_t      req_b_o,

    // contexts with an operation between issue and lane request
    output logic [MAX_CONTEXTS-1:0] busy_o
);

  function automatic logic [ORF_PORT_W-1:0] port_of(hbv_opnd_t opnd);
    case (opnd.space)
      SPACE_REG: return ORF_PORT_W'(opnd.index[BANK_W-1:0]);
      SPACE_CONST: return ORF_PORT_W'(ORF_PORT_CONST);
      SPACE_LB: return ORF_PORT_W'(ORF_PORT_LB);
      default: return ORF_PORT_W'(ORF_PORT_PAIR);
    endcase
  endfunction

  logic conflict;
  logic second_read;
  logic first_q;  // issued in the previous cycle
  logic conflict_q;
  logic second_q;  // conflicting operation, source b read in the previous cycle
  payload_t payload_q;
  logic [CTX_W-1:0] ctx_q;
  hbv_opnd_t src_a_q;
  hbv_opnd_t src_b_q;

  logic slot_a_valid;
  logic slot_b_valid;
  hbv_opnd_t slot_a;
  hbv_opnd_t slot_b;
  logic [ORF_PORT_W-1:0] port_a;
  logic [ORF_PORT_W-1:0] port_b;
  logic [ORF_PORT_W-1:0] port_a_q;
  logic [ORF_PORT_W-1:0] port_b_q;
  fp_t hold_a_q;
  fp_t [2**ORF_PORT_W-1:0] rdata;  // padded to the select width

  // READ SLOTS
  assign second_read = first_q && conflict_q;
  assign conflict = issue_use_a_i && issue_use_b_i && hbv_src_conflict(
      issue_src_a_i, issue_src_b_i
  );

  assign slot_a_valid = issue_valid_i && issue_use_a_i;
  assign slot_a = issue_src_a_i;
  assign slot_b_valid = second_read || (issue_valid_i && issue_use_b_i && !conflict);
  assign slot_b = second_read ? src_b_q : issue_src_b_i;
  assign port_a = port_of(slot_a);
  assign port_b = port_of(slot_b);
  assign port_ctx_o = second_read ? ctx_q : issue_ctx_i;

  always_comb begin
    for (int unsigned port = 0; port < ORF_PORTS; port++) begin
      port_re_o[port] = (slot_a_valid && (port_a == ORF_PORT_W'(port)))
          || (slot_b_valid && (port_b == ORF_PORT_W'(port)));
      port_index_o[port] = (slot_a_valid && (port_a == ORF_PORT_W'(port))) ? slot_a.index
          : slot_b.index;
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q    <= 1'b0;
      conflict_q <= 1'b0;
      second_q   <= 1'b0;
    end else begin
      first_q    <= issue_valid_i;
      conflict_q <= issue_valid_i && conflict;
      second_q   <= second_read;
    end
  end

  // OPERATION AND OPERANDS
  always_comb begin
    rdata = '0;
    rdata[ORF_PORTS-1:0] = port_rdata_i;
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      payload_q <= issue_payload_i;
      ctx_q     <= issue_ctx_i;
      src_a_q   <= issue_src_a_i;
      src_b_q   <= issue_src_b_i;
      port_a_q  <= port_a;
    end
    if (slot_b_valid) port_b_q <= port_b;
  end

  // READ DATA TIMING
  // The read addresses pass the transport registers of the operand store, so what the data
  // side needs is carried XPORT_RD_ADDR cycles further before the words arrive.
  typedef struct packed {
    logic                  single;  // one-cycle read, words arrive
    logic                  hold;  // first read of a conflicting operation, source a arrives
    logic                  second;  // second read, source b arrives
    logic [CTX_W-1:0]      ctx;
    logic [ORF_PORT_W-1:0] port_a;
    logic [ORF_PORT_W-1:0] port_b;
    logic                  a_reg;  // source a is a register
    logic [REG_W-1:0]      a_index;
    logic                  b_reg;
    logic [REG_W-1:0]      b_index;
  } read_step_t;

  read_step_t [XPORT_RD_ADDR:0] read_step;  // entry k holds the reads of k cycles ago
  payload_t   [XPORT_RD_ADDR:0] payload_step;
  read_step_t                   read_data;
  payload_t                     payload_data;

  assign read_step[0] = '{
          single: first_q && !conflict_q,
          hold: second_read,
          second: second_q,
          ctx: ctx_q,
          port_a: port_a_q,
          port_b: port_b_q,
          a_reg: src_a_q.space == SPACE_REG,
          a_index: src_a_q.index[REG_W-1:0],
          b_reg: src_b_q.space == SPACE_REG,
          b_index: src_b_q.index[REG_W-1:0]
      };
  assign payload_step[0] = payload_q;

  for (genvar k = 1; k <= XPORT_RD_ADDR; k++) begin : g_step
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) read_step[k] <= '0;
      else read_step[k] <= read_step[k-1];
    end

    always_ff @(posedge clk_i) payload_step[k] <= payload_step[k-1];
  end

  assign read_data    = read_step[XPORT_RD_ADDR];
  assign payload_data = payload_step[XPORT_RD_ADDR];

  always_comb begin
    busy_o = '0;
    for (int unsigned k = 0; k <= XPORT_RD_ADDR; k++) begin
      if (read_step[k].single || read_step[k].hold || read_step[k].second)
        busy_o[read_step[k].ctx] = 1'b1;
    end
  end

  // FORWARD
  // A register written back after its read at the macros, but before the words reach the lane
  // request, is taken from the write-back instead. The newest write of the register wins.
  fp_t word_a;
  fp_t word_b;

  always_comb begin
    word_a = rdata[read_data.port_a];
    word_b = rdata[read_data.port_b];
    for (int k = FwdSources - 1; k >= 0; k--) begin
      if (fwd_valid_i[k] && fwd_ctx_i[k] == read_data.ctx) begin
        if (read_data.a_reg && fwd_reg_i[k] == read_data.a_index) word_a = fwd_data_i[k];
        if (read_data.b_reg && fwd_reg_i[k] == read_data.b_index) word_b = fwd_data_i[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_data.hold) hold_a_q <= word_a;
  end

  assign req_valid_o   = read_data.single || read_data.second;
  assign req_payload_o = payload_data;
  assign req_a_o       = read_data.second ? hold_a_q : word_a;
  assign req_b_o       = word_b;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_idle_after_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_read |-> !issue_valid_i);
  a_ports_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_a_valid && slot_b_valid |-> port_a != port_b);
  a_no_out_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slot_a_valid -> slot_a.space != SPACE_OUT) && (slot_b_valid -> slot_b.space != SPACE_OUT));
`endif

endmodule
