+incdir+rtl/include
rtl/lib/cl2_rst_sync.v
rtl/lib/cl2_ram_sp.v
rtl/lib/cl2_ram_1r1w.v
rtl/lib/cl2_fifo.v
rtl/lib/cl2_secded_enc.v
rtl/lib/cl2_secded_dec.v
rtl/bank/cl2_data_array.v
rtl/bank/cl2_plru.v
rtl/bank/cl2_bank_arb.v
rtl/bank/cl2_bank_rows.v
rtl/bank/cl2_bank_match.v
rtl/bank/cl2_bank_pfuse.v
rtl/bank/cl2_bank_decide.v
rtl/bank/cl2_bank_mnt.v
rtl/bank/cl2_bank_fix.v
rtl/bank/cl2_bank_srsp.v
rtl/bank/cl2_bank_dcmd.v
rtl/bank/cl2_bank_lbuf.v
rtl/bank/cl2_pipe_init.v
rtl/bank/cl2_pipe_issue.v
rtl/bank/cl2_pipe_lookup.v
rtl/bank/cl2_pipe_repair.v
rtl/bank/cl2_pipe_write.v
rtl/bank/cl2_pipe_outcome.v
rtl/bank/cl2_pipe_respond.v
rtl/bank/cl2_bank_pipe.v
rtl/bank/cl2_mshr_table.v
rtl/bank/cl2_mshr_join.v
rtl/bank/cl2_mshr_fwd.v
rtl/bank/cl2_mshr_ar.v
rtl/bank/cl2_mshr_wake.v
rtl/bank/cl2_mshr.v
rtl/bank/cl2_ctrack.v
rtl/bank/cl2_snoop.v
rtl/bank/cl2_victim.v
rtl/bank/cl2_wbslot.v
rtl/bank/cl2_bank_rsp.v
rtl/bank/cl2_amo_alu.v
rtl/bank/cl2_bank_rmw.v
rtl/bank/cl2_scrub.v
rtl/bank/cl2_bank_mrg.v
rtl/bank/cl2_bank_events.v
rtl/bank/cl2_bank_config.v
rtl/bank/cl2_bank_request.v
rtl/bank/cl2_bank_buffer.v
rtl/bank/cl2_bank_collect.v
rtl/bank/cl2_bank_status.v
rtl/bank/cl2_bank.v
rtl/port/cl2_credit_return.v
rtl/port/cl2_req_pool.v
rtl/port/cl2_rsp_queue.v
rtl/port/cl2_snp_queue.v
rtl/port/cl2_srsp_fifo.v
rtl/port/cl2_core_adapter.v
rtl/port/cl2_req_arb.v
rtl/port/cl2_xbar.v
rtl/mem/cl2_axi_master.v
rtl/ctl/cl2_regs.v
rtl/ctl/cl2_errlog.v
rtl/ctl/cl2_perf.v
rtl/ctl/cl2_maint_walk.v
rtl/ctl/cl2_maint.v
rtl/io/cl2_io_decerr.v
rtl/io/cl2_io_decode.v
rtl/io/cl2_io_step.v
rtl/io/cl2_io_age.v
rtl/io/cl2_io_rslot.v
rtl/io/cl2_io_rseq.v
rtl/io/cl2_io_rdata.v
rtl/io/cl2_io_rd.v
rtl/io/cl2_io_wctl.v
rtl/io/cl2_io_collect.v
rtl/io/cl2_io_wbuf.v
rtl/io/cl2_io_wr.v
rtl/io/cl2_io_queue.v
rtl/io/cl2_io_head.v
rtl/io/cl2_io_free.v
rtl/io/cl2_io_port.v
rtl/pf/cl2_pf_train.v
rtl/pf/cl2_pf_gen.v
rtl/pf/cl2_pf_issue.v
rtl/pf/cl2_prefetch.v
rtl/top/cl2_top.v
