rtl/hz_pkg.sv
rtl/hz_sync.sv
rtl/hz_fifo.sv
rtl/hz_ram_1r1w.sv
rtl/hz_axi_front_pkg.sv
rtl/hz_axi_front_rr.sv
rtl/hz_axi_front_rd_split.sv
rtl/hz_axi_front_rd_resp.sv
rtl/hz_axi_front_wr.sv
rtl/hz_axi_front.sv
rtl/hz_req_queue_pkg.sv
rtl/hz_req_queue_free_list.sv
rtl/hz_req_queue_age.sv
rtl/hz_req_queue_bank_table.sv
rtl/hz_req_queue_hazard.sv
rtl/hz_req_queue_entry.sv
rtl/hz_req_queue_occupancy.sv
rtl/hz_req_queue.sv
rtl/hz_bank_timing_pkg.sv
rtl/hz_bank_timing_counter.sv
rtl/hz_bank_timing_cfg.sv
rtl/hz_bank_timing_bank.sv
rtl/hz_bank_timing_rank.sv
rtl/hz_bank_timing.sv
rtl/hz_sched_pick.sv
rtl/hz_sched_select.sv
rtl/hz_sched_elig.sv
rtl/hz_sched_bank.sv
rtl/hz_sched_dir.sv
rtl/hz_sched_credit.sv
rtl/hz_sched_head.sv
rtl/hz_sched_grant.sv
rtl/hz_sched.sv
rtl/hz_dfi_if_issue.sv
rtl/hz_dfi_if_wrpath.sv
rtl/hz_dfi_if_rdpath.sv
rtl/hz_dfi_if.sv
rtl/hz_refresh_pkg.sv
rtl/hz_refresh_window.sv
rtl/hz_refresh_alert_check.sv
rtl/hz_refresh_seq_cmd.sv
rtl/hz_refresh_seq.sv
rtl/hz_refresh_policy.sv
rtl/hz_refresh.sv
rtl/hz_prac_abo.sv
rtl/hz_prac_pair_flags.sv
rtl/hz_prac_count.sv
rtl/hz_prac_limit.sv
rtl/hz_prac_budget.sv
rtl/hz_prac_hh.sv
rtl/hz_prac_attr.sv
rtl/hz_prac_periodic.sv
rtl/hz_prac_quota.sv
rtl/hz_prac_quota_check.sv
rtl/hz_prac.sv
rtl/hz_csr_pkg.sv
rtl/hz_csr_counter.sv
rtl/hz_csr_counter_bank.sv
rtl/hz_csr_counters.sv
rtl/hz_csr_global.sv
rtl/hz_csr.sv
rtl/hz_ddr5_mc.sv
