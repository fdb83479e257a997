`include "lg_defines.vh"

// Handshake assertions for lg_output, bound to every instance
module lg_output_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_axi_wr_awvalid,
    input logic                      m_axi_wr_awready,
    input logic [ `LG_WR_ID_W-1:0]   m_axi_wr_awid,
    input logic [  `LG_ADDR_W-1:0]   m_axi_wr_awaddr,
    input logic [             7:0]   m_axi_wr_awlen,
    input logic                      m_axi_wr_wvalid,
    input logic                      m_axi_wr_wready,
    input logic [  `LG_DATA_W-1:0]   m_axi_wr_wdata,
    input logic [  `LG_STRB_W-1:0]   m_axi_wr_wstrb,
    input logic                      m_axi_wr_wlast,
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready,
    input logic [  `LG_DATA_W-1:0]   m_axis_tdata,
    input logic [  `LG_STRB_W-1:0]   m_axis_tkeep,
    input logic                      m_axis_tlast,
    input logic [ `LG_TUSER_W-1:0]   m_axis_tuser,
    input logic                      ro_req_valid,
    input logic                      ro_req_ready,
    input logic [  `LG_LANE_W-1:0]   ro_req_lane,
    input logic                      ro_req_discard,
    input logic                      cmp_valid,
    input logic                      cmp_ready
);

    property p_aw_stable;
        @(posedge clk) disable iff (!rst_n)
        m_axi_wr_awvalid && !m_axi_wr_awready |=> m_axi_wr_awvalid && $stable(m_axi_wr_awid) &&
                                                  $stable(m_axi_wr_awaddr) && $stable(m_axi_wr_awlen);
    endproperty
    a_aw_stable: assert property (p_aw_stable);

    property p_w_stable;
        @(posedge clk) disable iff (!rst_n)
        m_axi_wr_wvalid && !m_axi_wr_wready |=> m_axi_wr_wvalid && $stable(m_axi_wr_wdata) &&
                                                $stable(m_axi_wr_wstrb) && $stable(m_axi_wr_wlast);
    endproperty
    a_w_stable: assert property (p_w_stable);

    property p_t_stable;
        @(posedge clk) disable iff (!rst_n)
        m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
                                            $stable(m_axis_tkeep) && $stable(m_axis_tlast) &&
                                            $stable(m_axis_tuser);
    endproperty
    a_t_stable: assert property (p_t_stable);

    property p_req_stable;
        @(posedge clk) disable iff (!rst_n)
        ro_req_valid && !ro_req_ready |=> ro_req_valid && $stable(ro_req_lane) &&
                                          $stable(ro_req_discard);
    endproperty
    a_req_stable: assert property (p_req_stable);

    // Writes never carry an empty strobe, and bursts stay inside 4 KB
    property p_strobe;
        @(posedge clk) disable iff (!rst_n)
        m_axi_wr_wvalid |-> m_axi_wr_wstrb != '0;
    endproperty
    a_strobe: assert property (p_strobe);

    property p_page;
        @(posedge clk) disable iff (!rst_n)
        m_axi_wr_awvalid |-> ({1'b0, m_axi_wr_awaddr[11:6]} + {1'b0, m_axi_wr_awlen[5:0]} < 7'd64) &&
                             (m_axi_wr_awlen < 8'd64) && (m_axi_wr_awaddr[5:0] == 6'd0);
    endproperty
    a_page: assert property (p_page);

    c_cmp_wait: cover property (@(posedge clk) cmp_valid && !cmp_ready);

endmodule

bind lg_output lg_output_checker u_output_checker (.*);
