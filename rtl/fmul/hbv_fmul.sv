// Field unit: multiply, linear and Legendre lanes side by side.
module hbv_fmul #(
    parameter hbv_pkg::hbv_cfg_t Cfg       = hbv_pkg::HBV_CFG_DEFAULT,
    parameter type               mul_req_t = hbv_pkg::hbv_mul_req_t,
    parameter type               lin_req_t = hbv_pkg::hbv_lin_req_t,
    parameter type               leg_req_t = hbv_pkg::hbv_leg_req_t,
    parameter type               wb_t      = hbv_pkg::hbv_wb_t,
    parameter type               store_t   = hbv_pkg::hbv_store_t,
    parameter type               leg_rsp_t = hbv_pkg::hbv_leg_rsp_t,
    parameter type               fail_t    = hbv_pkg::hbv_fail_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 mul_valid_i,
    input  mul_req_t                             mul_req_i,
    input  logic                                 lin_valid_i,
    input  lin_req_t                             lin_req_i,
    input  logic                                 leg_valid_i,
    input  leg_req_t                             leg_req_i,
    output logic                                 leg_ready_o,
    input  logic                                 flush_valid_i,
    input  logic     [       hbv_pkg::CTX_W-1:0] flush_ctx_i,
    output logic                                 mul_wb_valid_o,
    output wb_t                                  mul_wb_o,
    output logic                                 lin_wb_valid_o,
    output wb_t                                  lin_wb_o,
    output logic                                 store_valid_o,
    output store_t                               store_o,
    output logic                                 leg_rsp_valid_o,
    output leg_rsp_t                             leg_rsp_o,
    output logic                                 leg_fail_valid_o,
    output fail_t                                leg_fail_o,
    output logic     [hbv_pkg::MAX_CONTEXTS-1:0] idle_o
);

  // MULTIPLY LANE
  hbv_fmul_mul #(
      .Cfg      (Cfg),
      .mul_req_t(mul_req_t),
      .wb_t     (wb_t)
  ) u_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (mul_valid_i),
      .req_i     (mul_req_i),
      .wb_valid_o(mul_wb_valid_o),
      .wb_o      (mul_wb_o)
  );

  // LINEAR LANE
  hbv_fmul_lin #(
      .Cfg      (Cfg),
      .lin_req_t(lin_req_t),
      .wb_t     (wb_t),
      .store_t  (store_t)
  ) u_lin (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (lin_valid_i),
      .req_i        (lin_req_i),
      .wb_valid_o   (lin_wb_valid_o),
      .wb_o         (lin_wb_o),
      .store_valid_o(store_valid_o),
      .store_o      (store_o)
  );

  // LEGENDRE LANE
  hbv_fmul_leg #(
      .Cfg      (Cfg),
      .leg_req_t(leg_req_t),
      .leg_rsp_t(leg_rsp_t),
      .fail_t   (fail_t)
  ) u_leg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (leg_valid_i),
      .req_i        (leg_req_i),
      .ready_o      (leg_ready_o),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .rsp_valid_o  (leg_rsp_valid_o),
      .rsp_o        (leg_rsp_o),
      .fail_valid_o (leg_fail_valid_o),
      .fail_o       (leg_fail_o),
      .idle_o       (idle_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned MulLatency = hbv_pkg::MUL_LAT;
  localparam int unsigned TagW = hbv_pkg::CTX_W + hbv_pkg::REG_W + hbv_pkg::FLAG_W + 2;

  logic [TagW-1:0] mul_req_tag;  // what a multiply slot writes and where
  logic [TagW-1:0] mul_wb_tag;
  logic mul_sent_q[MulLatency];  // slot entered 1 to MUL_LAT cycles ago
  logic [TagW-1:0] mul_sent_tag_q[MulLatency];

  assign mul_req_tag = {
    mul_req_i.ctx,
    mul_req_i.wr,
    mul_req_i.dst,
    mul_req_i.cond != hbv_pkg::COND_NONE,
    mul_req_i.flag_dst
  };
  assign mul_wb_tag = {
    mul_wb_o.ctx, mul_wb_o.wr, mul_wb_o.dst, mul_wb_o.flag_wr, mul_wb_o.flag_dst
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < MulLatency; s++) mul_sent_q[s] <= 1'b0;
    end else begin
      mul_sent_q[0] <= mul_valid_i;
      for (int unsigned s = 1; s < MulLatency; s++) mul_sent_q[s] <= mul_sent_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    mul_sent_tag_q[0] <= mul_req_tag;
    for (int unsigned s = 1; s < MulLatency; s++) mul_sent_tag_q[s] <= mul_sent_tag_q[s-1];
  end

  a_mul_below_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_wb_valid_o |-> mul_wb_o.data < hbv_pkg::P);

  // A multiply slot leaves exactly MUL_LAT cycles after it enters, with its own tag.
  a_mul_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_wb_valid_o == mul_sent_q[MulLatency-1]);
  a_mul_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_wb_valid_o |-> mul_wb_tag == mul_sent_tag_q[MulLatency-1]);
`endif

endmodule
