// Binds the property modules into their units, for every Verilator bench and every proof.

bind sp_cfg_shadow sp_cfg_props #(
    .TRACE_DEPTH(TRACE_DEPTH),
    .TRIG_STAGES(TRIG_STAGES),
    .MAX_GNT_LAT(MAX_GNT_LAT)
) u_cfg_props (.*);

bind sp_trig_seq sp_seq_props #(
    .TRIG_STAGES(TRIG_STAGES),
    .CNT_W      (CNT_W)
) u_seq_props (.*);

bind sp_chk_order sp_order_props #(
    .OUTSTANDING(OUTSTANDING),
    .WR_TRACK   (WR_TRACK)
) u_order_props (.*);

bind sp_chk_gnt_lat sp_gnt_lat_props #(.MAX_GNT_LAT(MAX_GNT_LAT)) u_gnt_lat_props (.*);

bind sp_trace_buf sp_trace_buf_props #(
    .TRACE_DEPTH(TRACE_DEPTH),
    .AUTO_ARM   (AUTO_ARM)
) u_trace_buf_props (.*);

bind sp_slave sp_slave_props #(
    .ID_W(ID_W)
) u_slave_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .slv_req_req_i   (slv_req_i.req),
    .slv_req_we_i    (slv_req_i.we),
    .slv_req_id_i    (slv_req_i.id),
    .slv_gnt_o       (slv_gnt_o),
    .slv_rsp_rvalid_o(slv_rsp_o.rvalid),
    .slv_rsp_id_o    (slv_rsp_o.id),
    .buf_i           (buf_i),
    .rd_req_o        (rd_req_o),
    .rd_index_o      (rd_index_o)
);
