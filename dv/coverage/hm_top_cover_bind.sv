// Cover point binding

bind hm_top hm_top_cover #(
    .Build(Build)
) u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .presetn        (presetn),
    .m_llr_tvalid   (m_llr_tvalid),
    .m_llr_tready   (m_llr_tready),
    .m_llr_tlast    (m_llr_tlast),
    .psel           (psel),
    .penable        (penable),
    .pready         (pready),
    .cfg_slots      (cfg_slots),
    .acq_slot       (acq_slot),
    .burst_active   (burst_active),
    .burst_valid    (burst_valid),
    .burst          (burst),
    .cut_valid      (cut_valid),
    .cand_valid     (cand_valid),
    .fine_valid     (fine_valid),
    .fine           (fine),
    .clip_event     (clip_event),
    .ant_stalled    (ant_stalled),
    .ant_dropped    (ant_dropped),
    .store_free     (store_free),
    .commit         (u_ctrl.commit),
    .irq_events     (u_ctrl.irq_events),
    .cut_cause      (u_ctrl.cut_cause),
    .validate_done  (u_ctrl.validate_done),
    .validate_reason(u_ctrl.validate_reason),
    .seq_state      (u_ctrl.status.seq_state),
    .admit          (u_ctrl.u_seq.admit),
    .front_block    (u_ctrl.u_seq.front_block_q),
    .front_need     (u_ctrl.u_seq.front_need_q)
);
