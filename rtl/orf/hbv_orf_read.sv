// Operand read sequencer of one lane, splitting a port conflict over two cycles.
module hbv_orf_read
  import hbv_pkg::*;
#(
    parameter type payload_t = logic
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

    // read ports, address in this cycle and data in the next
    output logic [ORF_PORTS-1:0]                   port_re_o,
    output logic [ORF_PORTS-1:0][OPND_INDEX_W-1:0] port_index_o,
    output logic [    CTX_W-1:0]                   port_ctx_o,
    input  fp_t  [ORF_PORTS-1:0]                   port_rdata_i,

    // lane request
    output logic     req_valid_o,
    output payload_t req_payload_o,
    output fp_t      req_a_o,
    output fp_t      req_b_o,

    // an operation between issue and lane
    output logic             busy_o,
    output logic [CTX_W-1:0] busy_ctx_o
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
      src_b_q   <= issue_src_b_i;
      port_a_q  <= port_a;
    end
    if (slot_b_valid) port_b_q <= port_b;
    if (second_read) hold_a_q <= rdata[port_a_q];
  end

  assign req_valid_o   = (first_q && !conflict_q) || second_q;
  assign req_payload_o = payload_q;
  assign req_a_o       = second_q ? hold_a_q : rdata[port_a_q];
  assign req_b_o       = rdata[port_b_q];
  assign busy_o        = first_q || second_q;
  assign busy_ctx_o    = ctx_q;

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
