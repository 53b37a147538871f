// =============================================================================
// oc_demod_binds_a.sv : checker binds of the register block and the burst plan
// =============================================================================

bind oc_demod_regs oc_demod_regs_checker #(
    .RefCountW(RefCountW)
) u_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq           (irq),
    .take          ({out_refs.take, ingest_refs.take, plan_refs.take}),
    .take_bank     ({out_refs.take_bank, ingest_refs.take_bank, plan_refs.take_bank}),
    .release_ref   ({out_refs.release_ref, ingest_refs.release_ref, plan_refs.release_ref}),
    .release_bank  ({out_refs.release_bank, ingest_refs.release_bank, plan_refs.release_bank}),
    .ref_count     (ref_count),
    .epoch_valid   (epoch_valid),
    .epoch_first   ({epoch_first[1], epoch_first[0]}),
    .bank_words    ({bank_entry[1][15], bank_entry[1][14], bank_entry[1][13], bank_entry[1][12],
                     bank_entry[1][11], bank_entry[1][10], bank_entry[1][9], bank_entry[1][8],
                     bank_entry[1][7], bank_entry[1][6], bank_entry[1][5], bank_entry[1][4],
                     bank_entry[1][3], bank_entry[1][2], bank_entry[1][1], bank_entry[1][0],
                     bank_entry[0][15], bank_entry[0][14], bank_entry[0][13], bank_entry[0][12],
                     bank_entry[0][11], bank_entry[0][10], bank_entry[0][9], bank_entry[0][8],
                     bank_entry[0][7], bank_entry[0][6], bank_entry[0][5], bank_entry[0][4],
                     bank_entry[0][3], bank_entry[0][2], bank_entry[0][1], bank_entry[0][0]}),
    .write_fire    (write_fire),
    .write_refused (write_refused)
);

bind oc_demod_plan oc_demod_plan_checker #(
    .Banks(Banks)
) u_plan_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_lookup_rd  (port_lookup_rd),
    .port_lookup_wr  (port_lookup_wr),
    .port_sweep_rd   (port_sweep_rd),
    .port_list_wr    (port_list_wr),
    .bank_used       (bank_used),
    .bank_closing    (bank_closing),
    .bank_tag        (bank_tag),
    .bank_mc_valid   (bank_mc_valid),
    .bank_mc         (bank_mc),
    .hdr_take        (hdr_take),
    .hdr_new         (hdr_new),
    .hdr_bank        (hdr_bank),
    .hdr_mc_valid    (hdr_mc_valid),
    .hdr_mc          (hdr_mc),
    .free_valid      (free_valid),
    .free_bank       (free_bank),
    .list_busy       (list_busy),
    .list_busy_bank  (list_busy_bank),
    .list_wp         (u_list.in_wp),
    .list_slots      (u_list.in_slots),
    .sweep_busy      (u_close.state != '0),
    .sweep_bank      (sweep_bank),
    .ref_take        (refs.take),
    .ref_take_bank   (refs.take_bank),
    .ref_release     (refs.release_ref),
    .ref_release_bank(refs.release_bank),
    .s_list_tready   (s_list_tready),
    .req_valid       (lookup.req_valid),
    .req_ready       (lookup.req_ready),
    .rsp_valid       (lookup.rsp_valid),
    .side_valid      (side.valid),
    .side_ready      (side.ready),
    .side_carrier    (side.carrier),
    .side_burst      (side.burst)
);
