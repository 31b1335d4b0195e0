// Command output stage: descriptor fields read at issue and the output register of each port.
module hbv_jobs_output
  import hbv_pkg::*;
  import hbv_jobs_pkg::*;
#(
    parameter type start_t = hbv_start_t,
    parameter type xmd_start_t = hbv_xmd_start_t,
    parameter type parse_cmd_t = hbv_parse_cmd_t,
    parameter type out_req_t = hbv_out_req_t,
    parameter type page_req_t = hbv_page_req_t,
    parameter type scalar_req_t = hbv_scalar_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Parameter RAM write at admission, read at issue
    input logic                        admit_i,
    input logic            [CTX_W-1:0] admit_ctx_i,
    input hbv_job_params_t             admit_params_i,
    input logic                        read_i,
    input logic            [CTX_W-1:0] read_ctx_i,

    // Issued command and the fields of its context
    input logic                        load_i,
    input logic       [     CTX_W-1:0] load_ctx_i,
    input logic       [JOB_PORT_W-1:0] load_port_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the row is passed whole, the payload uses part of it
    input hbv_phase_t                  load_phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [     GEN_W-1:0] gen_i,
    input logic       [   COUNT_W-1:0] count_i,
    input logic       [   COUNT_W-1:0] record_i,
    input logic       [AXI_ADDR_W-1:0] record_addr_i,
    input logic                        affine_i,
    input logic       [ MSG_LEN_W-1:0] msg_len_i,
    input logic       [DST_SLOT_W-1:0] dst_slot_i,

    // Port occupancy
    output logic [JOB_PORTS-1:0]            port_valid_o,
    output logic [JOB_PORTS-1:0][CTX_W-1:0] port_ctx_o,

    // Command ports
    output logic        map_start_valid_o,
    input  logic        map_start_ready_i,
    output start_t      map_start_o,
    output logic        g2_start_valid_o,
    input  logic        g2_start_ready_i,
    output start_t      g2_start_o,
    output logic        g1_start_valid_o,
    input  logic        g1_start_ready_i,
    output start_t      g1_start_o,
    output logic        pair_start_valid_o,
    input  logic        pair_start_ready_i,
    output start_t      pair_start_o,
    output logic        xmd_start_valid_o,
    input  logic        xmd_start_ready_i,
    output xmd_start_t  xmd_start_o,
    output logic        parse_cmd_valid_o,
    input  logic        parse_cmd_ready_i,
    output parse_cmd_t  parse_cmd_o,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output out_req_t    out_o,
    output logic        page_req_valid_o,
    input  logic        page_req_ready_i,
    output page_req_t   page_req_o,
    output logic        scalar_req_valid_o,
    input  logic        scalar_req_ready_i,
    output scalar_req_t scalar_req_o
);

  localparam logic [LB_SLOT_W-1:0] FirstPointSlot = LB_SLOT_W'(8);

  logic        [JOB_PORTS-1:0] port_valid_q;
  logic        [JOB_PORTS-1:0] port_ready;
  start_t      [          3:0] start_q;
  xmd_start_t                  xmd_q;
  parse_cmd_t                  parse_q;
  out_req_t                    out_q;
  page_req_t                   page_q;
  scalar_req_t                 scalar_q;

  assign port_ready = {
    scalar_req_ready_i,
    page_req_ready_i,
    out_ready_i,
    parse_cmd_ready_i,
    xmd_start_ready_i,
    pair_start_ready_i,
    g1_start_ready_i,
    g2_start_ready_i,
    map_start_ready_i
  };

  // PARAMETER RAM
  hbv_job_params_t params;

  // Only a running context issues and only a free one is admitted, so the addresses differ.
  hbv_ram_1r1w #(
      .Width      ($bits(hbv_job_params_t)),
      .Depth      (MAX_CONTEXTS),
      .NoCollision(1'b1)
  ) u_params (
      .clk_i  (clk_i),
      .we_i   (admit_i),
      .waddr_i(admit_ctx_i),
      .wdata_i(admit_params_i),
      .re_i   (read_i),
      .raddr_i(read_ctx_i),
      .rdata_o(params)
  );

  // OUTPUT REGISTERS
  // A command whose job committed while its fields were read is dropped here. A command
  // already in its output register stays until taken, and the flush of its context waits.
  logic [COUNT_W-1:0] routine_count;
  logic [COUNT_W-1:0] parse_count;

  logic [AXI_ADDR_W-1:0] record_offset;
  logic [AXI_ADDR_W-1:0] record_table_addr;

  assign record_offset = AXI_ADDR_W'(record_i) << 5;
  assign record_table_addr = load_phase_i.per_record ? params.key_addr + record_offset :
                                                       params.key_addr;

  logic [PAIR_SLOT_W-1:0] start_pair;

  always_comb begin
    case (load_phase_i.pair)
      PAIR_NUMBER_FIRST_DATA: start_pair = PAIR_SLOT_W'(PAIR_FIRST_DATA);
      PAIR_NUMBER_RECORD: start_pair = record_i + 1'b1;
      default: start_pair = PAIR_SLOT_W'(PAIR_SIG);
    endcase
    case (load_phase_i.routine_count)
      AMOUNT_ONE: routine_count = COUNT_W'(1'b1);
      AMOUNT_TWO: routine_count = COUNT_W'(2'd2);
      AMOUNT_N: routine_count = count_i;
      default: routine_count = count_i + COUNT_W'(1'b1);
    endcase
    parse_count = (load_phase_i.parse_count == AMOUNT_N) ? count_i : COUNT_W'(1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < JOB_PORTS; p++) begin
        if (load_i && load_port_i == JOB_PORT_W'(p)) port_valid_q[p] <= 1'b1;
        else if (port_ready[p]) port_valid_q[p] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int unsigned u = 0; u < 4; u++) begin
        if (load_port_i == JOB_PORT_W'(u)) begin
          start_q[u] <= '{
              ctx: load_ctx_i,
              gen: gen_i,
              routine: load_phase_i.routine_id,
              count: routine_count,
              kfmt_affine: affine_i,
              pair: start_pair
          };
        end
      end
      if (load_port_i == JOB_PORT_W'(JOB_PORT_XMD)) begin
        xmd_q <= '{
            ctx: load_ctx_i,
            gen: gen_i,
            msg_addr: load_phase_i.per_record ? record_addr_i : params.msg_addr,
            msg_len: msg_len_i,
            dst_slot: dst_slot_i,
            g1: load_phase_i.hash_g1
        };
      end
      if (load_port_i == JOB_PORT_W'(JOB_PORT_PARSE)) begin
        parse_q.ctx <= load_ctx_i;
        parse_q.gen <= gen_i;
        // A screen reads the first pass from the load buffer, so that pass writes it too.
        parse_q.pass2 <= load_phase_i.parse_pass2 || load_phase_i.routine;
        parse_q.count <= load_phase_i.per_record ? COUNT_W'(1'b1) : parse_count;
        parse_q.slot <= FirstPointSlot;
        parse_q.key_affine <= affine_i;
        case (load_phase_i.parse_source)
          SOURCE_SIG: begin
            parse_q.enc  <= ENC_G2_COMPRESSED;
            parse_q.addr <= params.sig_addr;
          end
          SOURCE_KEY: begin
            parse_q.enc  <= affine_i ? ENC_G1_AFFINE : ENC_G1_COMPRESSED;
            parse_q.addr <= params.key_addr;
          end
          SOURCE_BATCH_KEY: begin
            parse_q.enc  <= ENC_BATCH_KEY;
            parse_q.addr <= record_table_addr;
          end
          SOURCE_BATCH_SIG: begin
            parse_q.enc  <= ENC_BATCH_SIG;
            parse_q.addr <= record_table_addr;
          end
          SOURCE_BATCH_RECORD: begin
            parse_q.enc  <= ENC_BATCH_RECORD;
            parse_q.addr <= record_table_addr;
          end
          default: begin
            parse_q.enc  <= ENC_PAIR_RECORD;
            parse_q.addr <= record_table_addr;
          end
        endcase
      end
      if (load_port_i == JOB_PORT_W'(JOB_PORT_OUT)) begin
        out_q <= '{
            ctx: load_ctx_i,
            gen: gen_i,
            out_addr: params.out_addr,
            g1: load_phase_i.hash_g1
        };
      end
      if (load_port_i == JOB_PORT_W'(JOB_PORT_PAGES)) begin
        page_q <= '{ctx: load_ctx_i, gen: gen_i, pages: hbv_pages_for(count_i)};
      end
      if (load_port_i == JOB_PORT_W'(JOB_PORT_SCALAR)) begin
        scalar_q <= '{ctx: load_ctx_i, gen: gen_i};
      end
    end
  end

  assign map_start_valid_o  = port_valid_q[JOB_PORT_MAP];
  assign g2_start_valid_o   = port_valid_q[JOB_PORT_G2];
  assign g1_start_valid_o   = port_valid_q[JOB_PORT_G1];
  assign pair_start_valid_o = port_valid_q[JOB_PORT_PAIR];
  assign xmd_start_valid_o  = port_valid_q[JOB_PORT_XMD];
  assign parse_cmd_valid_o  = port_valid_q[JOB_PORT_PARSE];
  assign out_valid_o        = port_valid_q[JOB_PORT_OUT];
  assign map_start_o        = start_q[JOB_PORT_MAP];
  assign g2_start_o         = start_q[JOB_PORT_G2];
  assign g1_start_o         = start_q[JOB_PORT_G1];
  assign pair_start_o       = start_q[JOB_PORT_PAIR];
  assign xmd_start_o        = xmd_q;
  assign parse_cmd_o        = parse_q;
  assign out_o              = out_q;
  assign page_req_valid_o   = port_valid_q[JOB_PORT_PAGES];
  assign page_req_o         = page_q;
  assign scalar_req_valid_o = port_valid_q[JOB_PORT_SCALAR];
  assign scalar_req_o       = scalar_q;

  assign port_valid_o       = port_valid_q;
  for (genvar u = 0; u < 4; u++) begin : g_start_ctx
    assign port_ctx_o[u] = start_q[u].ctx;
  end
  assign port_ctx_o[JOB_PORT_XMD] = xmd_q.ctx;
  assign port_ctx_o[JOB_PORT_PARSE] = parse_q.ctx;
  assign port_ctx_o[JOB_PORT_OUT] = out_q.ctx;
  assign port_ctx_o[JOB_PORT_PAGES] = page_q.ctx;
  assign port_ctx_o[JOB_PORT_SCALAR] = scalar_q.ctx;

  // ASSERTIONS
`ifndef SYNTHESIS
  // outputs hold until taken
  property p_stable(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_map_stable :
  assert property (p_stable(map_start_valid_o, map_start_ready_i, map_start_o));
  a_g2_stable :
  assert property (p_stable(g2_start_valid_o, g2_start_ready_i, g2_start_o));
  a_g1_stable :
  assert property (p_stable(g1_start_valid_o, g1_start_ready_i, g1_start_o));
  a_pair_stable :
  assert property (p_stable(pair_start_valid_o, pair_start_ready_i, pair_start_o));
  a_xmd_stable :
  assert property (p_stable(xmd_start_valid_o, xmd_start_ready_i, xmd_start_o));
  a_parse_stable :
  assert property (p_stable(parse_cmd_valid_o, parse_cmd_ready_i, parse_cmd_o));
  a_out_stable :
  assert property (p_stable(out_valid_o, out_ready_i, out_o));
  a_page_stable :
  assert property (p_stable(page_req_valid_o, page_req_ready_i, page_req_o));
  a_scalar_stable :
  assert property (p_stable(scalar_req_valid_o, scalar_req_ready_i, scalar_req_o));
`endif

endmodule
