`include "lg_defines.vh"

// Lane, readout, record and write-port rules of lg_output
module lg_output_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         m_axi_wr_awvalid,
    input logic                         m_axi_wr_awready,
    input logic [      `LG_WR_ID_W-1:0] m_axi_wr_awid,
    input logic [       `LG_ADDR_W-1:0] m_axi_wr_awaddr,
    input logic [                  7:0] m_axi_wr_awlen,
    input logic                         m_axi_wr_wvalid,
    input logic                         m_axi_wr_wready,
    input logic [       `LG_DATA_W-1:0] m_axi_wr_wdata,
    input logic [       `LG_STRB_W-1:0] m_axi_wr_wstrb,
    input logic                         m_axi_wr_wlast,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tready,
    input logic [       `LG_DATA_W-1:0] m_axis_tdata,
    input logic [       `LG_STRB_W-1:0] m_axis_tkeep,
    input logic                         m_axis_tlast,
    input logic [      `LG_TUSER_W-1:0] m_axis_tuser,
    input logic                         frm_valid,
    input logic [       `LG_LANE_W-1:0] frm_lane,
    input logic [        `LG_JOB_W-1:0] frm_job,
    input logic [    `LG_NUM_LANES-1:0] lane_done,
    input logic                         lane_free_valid,
    input logic [       `LG_LANE_W-1:0] lane_free_lane,
    input logic                         ro_req_valid,
    input logic                         ro_req_ready,
    input logic [       `LG_LANE_W-1:0] ro_req_lane,
    input logic                         ro_req_discard,
    input logic                         ro_valid,
    input logic                         ro_ready,
    input logic                         ro_last,
    input logic [           `LG_NUM_JOBS-1:0] job_valid,
    input logic                         bag_done_valid,
    input logic [        `LG_JOB_W-1:0] bag_done_job,
    input logic                         cmp_valid,
    input logic                         cmp_ready,
    input logic [      `LG_QUEUE_W-1:0] cmp_queue,
    input logic [       `LG_ADDR_W-1:0] cmp_addr,
    input logic [         `LG_CR_W-1:0] cmp_data,
    input logic                         cmp_done_valid,
    input logic [      `LG_QUEUE_W-1:0] cmp_done_queue,
    input logic                         uw_valid,
    input logic                         uw_ready,
    input logic [       `LG_ADDR_W-1:0] uw_addr,
    input logic [      `LG_BEATS_W-1:0] uw_beats,
    input logic [       `LG_DATA_W-1:0] uw_data,
    input logic [       `LG_STRB_W-1:0] uw_strb,
    input logic                         uw_last
);

  localparam int LANES = `LG_NUM_LANES;
  localparam int JOBS = `LG_NUM_JOBS;

  wire req_take = ro_req_valid && ro_req_ready;
  wire cmp_take = cmp_valid && cmp_ready;

  // Lane from framing to lane_free, and whether its readout was asked for
  logic [LANES-1:0] framed_reg;
  logic [LANES-1:0] asked_reg;
  logic reading_reg;
  logic [31:0] bags_open_reg[JOBS];
  logic [`LG_QUEUE_W-1:0] cmp_open[$];
  bit cmp_wrong;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed_reg  <= '0;
      asked_reg   <= '0;
      reading_reg <= 1'b0;
    end else begin
      if (req_take) begin
        asked_reg[ro_req_lane] <= 1'b1;
        reading_reg <= !ro_req_discard;
      end
      if (ro_valid && ro_ready && ro_last) begin
        reading_reg <= 1'b0;
      end
      if (lane_free_valid) begin
        framed_reg[lane_free_lane] <= 1'b0;
        asked_reg[lane_free_lane]  <= 1'b0;
      end
      if (frm_valid) begin
        framed_reg[frm_lane] <= 1'b1;
        asked_reg[frm_lane]  <= 1'b0;
      end
    end
  end

  // Bags framed and not yet done, per job slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < JOBS; j++) begin
        bags_open_reg[j] <= '0;
      end
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        bags_open_reg[j] <= bags_open_reg[j] + 32'(frm_valid && frm_job == j) -
                            32'(bag_done_valid && bag_done_job == j);
      end
    end
  end

  // Completion records in request order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_open.delete();
      cmp_wrong <= 1'b0;
    end else begin
      if (cmp_done_valid) begin
        if (cmp_open.size() == 0 || cmp_open.pop_front() != cmp_done_queue) cmp_wrong <= 1'b1;
      end
      if (cmp_take) begin
        cmp_open.push_back(cmp_queue);
      end
    end
  end

  // Lanes: one readout or discard and one lane_free per framing
  a_frame_free :
  assert property (@(posedge clk) disable iff (!rst_n) frm_valid |-> !framed_reg[frm_lane])
  else $error("lg_output: lane %0d framed again before lane_free", frm_lane);

  a_req_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_take |-> framed_reg[ro_req_lane] && !asked_reg[ro_req_lane] && lane_done[ro_req_lane])
  else $error("lg_output: second or early readout of lane %0d", ro_req_lane);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_free_valid |-> framed_reg[lane_free_lane] && asked_reg[lane_free_lane] && !reading_reg)
  else $error("lg_output: lane_free of lane %0d before its readout ended", lane_free_lane);

  a_no_frame_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(frm_valid && lane_free_valid && frm_lane == lane_free_lane))
  else $error("lg_output: lane %0d framed and freed in one cycle", frm_lane);

  // Readout handshake
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ro_req_valid && !ro_req_ready |=> ro_req_valid && $stable({ro_req_lane, ro_req_discard}))
  else $error("lg_output: readout request changed or dropped while waiting");

  a_ro_asked :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid && ro_ready |-> reading_reg)
  else $error("lg_output: readout group taken with no readout asked");

  // bag_done never outruns the bags framed for its job
  a_bag_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    bag_done_valid |-> bags_open_reg[bag_done_job] != 0)
  else $error("lg_output: bag_done for job %0d with no bag open", bag_done_job);

  // lg_queue_jobs does not check the slot, so a bag_done on a free slot
  // would make it ask for a completion record
  a_bag_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    bag_done_valid |-> job_valid[bag_done_job])
  else $error("lg_output: bag_done for job slot %0d, which is not valid", bag_done_job);

  // Completion records
  a_cmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && !cmp_ready |=> cmp_valid && $stable({cmp_queue, cmp_addr, cmp_data}))
  else $error("lg_output: completion record changed or dropped while waiting");

  a_cmp_order :
  assert property (@(posedge clk) disable iff (!rst_n) !cmp_wrong)
  else $error("lg_output: cmp_done out of request order or with none asked");

  // Update writes
  a_uw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    uw_valid && !uw_ready |=> uw_valid && $stable({uw_addr, uw_beats, uw_data, uw_strb, uw_last}))
  else $error("lg_output: update write changed or dropped while waiting");

  // Write port
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wr_awvalid && !m_axi_wr_awready |=> m_axi_wr_awvalid &&
      $stable({m_axi_wr_awid, m_axi_wr_awaddr, m_axi_wr_awlen}))
  else $error("lg_output: AW changed or dropped while stalled");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wr_wvalid && !m_axi_wr_wready |=> m_axi_wr_wvalid &&
      $stable({m_axi_wr_wdata, m_axi_wr_wstrb, m_axi_wr_wlast}))
  else $error("lg_output: W changed or dropped while stalled");

  a_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wr_wvalid |-> m_axi_wr_wstrb != '0)
  else $error("lg_output: write beat with no strobe");

  a_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wr_awvalid |-> ({1'b0, m_axi_wr_awaddr[11:6]} + {1'b0, m_axi_wr_awlen[5:0]} < 7'd64) &&
      (m_axi_wr_awlen < 8'd64) && (m_axi_wr_awaddr[5:0] == 6'd0))
  else $error("lg_output: burst at %0h length %0d crosses 4 KB", m_axi_wr_awaddr, m_axi_wr_awlen);

  a_id_class :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wr_awvalid |-> m_axi_wr_awid <= 4'd3)
  else $error("lg_output: AWID %0d", m_axi_wr_awid);

  // Stream port
  a_t_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}))
  else $error("lg_output: stream beat changed or dropped while stalled");

  a_t_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tkeep[0] && (m_axis_tlast || &m_axis_tkeep))
  else $error("lg_output: TKEEP %0h", m_axis_tkeep);

  c_cmp_wait : cover property (@(posedge clk) cmp_valid && !cmp_ready);
  c_discard : cover property (@(posedge clk) req_take && ro_req_discard);
  c_stream_wait : cover property (@(posedge clk) m_axis_tvalid && !m_axis_tready);

endmodule

bind lg_output lg_output_chk u_output_chk (.*);
