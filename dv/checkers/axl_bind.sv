// Binds the protocol checkers to every instance of the top level (the checker wrapper takes
// the top level's parameters and ports by name), and the cache-event coverage monitor to every
// bank (on the bank's observation points).
bind axl_l2c axl_l2c_checkers #(
    .NumPorts   (NumPorts),
    .PortDataW  (PortDataW),
    .NumMemPorts(NumMemPorts),
    .MemDataW   (MemDataW),
    .CacheBytes (CacheBytes),
    .NumBanks   (NumBanks),
    .NumWays    (NumWays),
    .NumMshr    (NumMshr),
    .NumWb      (NumWb),
    .NumStreams (NumStreams),
    .PfBudget   (PfBudget),
    .NumParts   (NumParts)
) u_chk (.*);

// Cache-event coverage monitor of every bank, on the bank's observation points.
bind axl_bank axl_bank_cov_mon #(
    .BankIdx(BankIdx)
) u_cov_mon (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .obs_rd_hit_i     (obs_rd_hit),
    .obs_wr_hit_i     (obs_wr_hit),
    .obs_miss_i       (obs_miss),
    .obs_merge_i      (obs_merge),
    .obs_evict_i      (obs_evict),
    .obs_wb_around_i  (obs_wb_around),
    .obs_fill_i       (obs_fill),
    .obs_fill_err_i   (obs_fill_err),
    .obs_replay_i     (obs_replay),
    .obs_replay_wait_i(obs_replay_wait),
    .obs_wmb_fwd_i    (obs_wmb_fwd),
    .obs_wmb_drain_i  (obs_wmb_drain),
    .obs_wb_wait_i    (obs_wb_wait),
    .obs_wb_send_i    (obs_wb_send),
    .obs_amo_i        (obs_amo),
    .obs_amo_fwd_i    (obs_amo_fwd),
    .obs_amo_miss_i   (obs_amo_miss),
    .obs_amo_cmp_eq_i (obs_amo_cmp_eq),
    .obs_spm_i        (obs_spm),
    .obs_spm_decerr_i (obs_spm_decerr),
    .obs_maint_i      (obs_maint),
    .obs_maint_wb_i   (obs_maint_wb),
    .obs_scrub_i      (obs_scrub),
    .obs_tag_fix_i    (obs_tag_fix),
    .obs_data_fix_i   (obs_data_fix),
    .fill_valid_i     (fill_beat_valid_i)
);

// Race and resource cover monitor of every bank, on the bank's ports and its MSHR file's ports.
bind axl_bank axl_bank_race_mon #(
    .BankIdx(BankIdx),
    .NumWb  (axl_pkg::cfg_wb_out(Cfg))
) u_race_mon (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_i   (req_ready_o),
    .req_i         (req_i),
    .fill_valid_i  (fill_beat_valid_i),
    .fill_mshr_i   (fill_beat_i.mshr),
    .wb_valid_i    (wb_valid_o),
    .wb_ready_i    (wb_ready_i),
    .wb_i          (wb_o),
    .wb_ack_valid_i(wb_ack_valid_i),
    .wb_ack_i      (wb_ack_i),
    .mshr_free_i   (mshr_free_o),
    .err_valid_i   (err_valid_o),
    .err_i         (err_o),
    .csr_i         (csr_i),
    .mrg_wr_i      (u_mshr.mrg_wr_i),
    .mrg_idx_i     (u_mshr.mrg_idx_i),
    .inst_release_i(u_mshr.inst_release_i),
    .inst_idx_i    (u_mshr.inst_idx_i),
    .obs_wb_wait_i (obs_wb_wait),
    .obs_maint_i   (obs_maint),
    .obs_maint_wb_i(obs_maint_wb),
    .obs_park_i    (obs_park),
    .obs_behind_i  (obs_park_behind),
    .obs_again_i   (obs_park_again),
    .obs_hold_i    (obs_hold)
);

// Demand-read classification monitor of every bank (prefetch tests), on the bank's S3 state.
bind axl_bank axl_pf_class_mon u_pf_class_mon (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .commit_i  (commit),
    .op_i      (s3_op_q.req.op),
    .addr_i    (s3_op_q.req.addr),
    .tag_hit_i (t_hit_any),
    .mshr_hit_i(|m_lk_hit),
    .mshr_pf_i (m_st_pf),
    .act_i     (s3_dec.act)
);
