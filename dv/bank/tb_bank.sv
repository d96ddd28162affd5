module tb_bank #(
    parameter int BANKS   = 1,
    parameter int SETS    = 4,
    parameter int BANK_ID = 0,
    parameter int HAS_ECC = 1,
    parameter int HAS_ATOMICS = 1
);

  import cl2_ref_pkg::*;
  import bank_tb_pkg::*;

  `include "cl2_geom.vh"

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  longint cycle;

  always #5 clk = ~clk;

  // BANK PORTS
  logic                  xbar_req_valid;
  logic [           3:0] xbar_req_src;
  logic [           2:0] xbar_req_opcode;
  logic [          43:0] xbar_req_addr;
  logic [           5:0] xbar_req_txn;
  logic [           3:0] xbar_req_amo_op;
  logic                  xbar_req_amo_size;
  logic [          63:0] xbar_req_amo_data;
  logic [         511:0] xbar_req_wdata;
  logic [          63:0] xbar_req_wstrb;
  logic                  bank_req_open;
  logic [ CL2_NSRC-1:0]  bank_src_ok;
  logic [ CL2_NSRC-1:0]  xbar_rsp_free;
  logic [CL2_NCORE-1:0]  xbar_wback_free;

  logic                  bank_rspd_valid;
  logic [           3:0] bank_rspd_dest;
  logic [           2:0] bank_rspd_opcode;
  logic [           1:0] bank_rspd_status;
  logic [           5:0] bank_rspd_txn;
  logic [           6:0] bank_rspd_ctag;
  logic                  bank_rspd_half;
  logic                  bank_rspd_last;
  logic [         255:0] bank_rspd_data;
  logic                  bank_rspc_valid;
  logic [           3:0] bank_rspc_dest;
  logic [           2:0] bank_rspc_opcode;
  logic [           1:0] bank_rspc_status;
  logic [           5:0] bank_rspc_txn;
  logic [           6:0] bank_rspc_ctag;

  logic                  bank_snp_valid;
  logic [           2:0] bank_snp_core;
  logic                  bank_snp_opcode;
  logic [          37:0] bank_snp_addr;
  logic [           7:0] bank_snp_stag;
  logic [ CL2_NCORE-1:0] xbar_snp_ready;

  logic [ CL2_NCORE-1:0] bank_srsp_ready;
  logic                  xbar_srsp_valid;
  logic [           2:0] xbar_srsp_core;
  logic [           2:0] xbar_srsp_opcode;
  logic [          37:0] xbar_srsp_addr;
  logic [           7:0] xbar_srsp_stag;
  logic [           5:0] xbar_srsp_txn;
  logic                  xbar_srsp_last;
  logic [         255:0] xbar_srsp_data;

  logic [ CL2_NCORE-1:0] xbar_ack_valid;
  logic [CL2_NCORE*5-1:0] xbar_ack_tracker;

  logic                  bank_ar_valid;
  logic [          37:0] bank_ar_line;
  logic                  bank_ar_half;
  logic [           4:0] bank_ar_mshr;
  logic                  axm_ar_ready;
  logic                  axm_r_valid;
  logic [           4:0] axm_r_mshr;
  logic                  axm_r_half;
  logic                  axm_r_last;
  logic                  axm_r_err;
  logic                  axm_r_dec;
  logic [         255:0] axm_r_data;
  logic                  bank_aw_valid;
  logic [          37:0] bank_aw_line;
  logic                  axm_aw_ready;
  logic                  bank_w_valid;
  logic [         255:0] bank_w_data;
  logic                  bank_w_last;
  logic                  axm_w_ready;

  logic [     9*16-1:0]  ctl_part_mask;
  logic                  ctl_mask_write;
  logic [          23:0] ctl_scrub_interval;
  logic                  bank_init_done;
  logic [           3:0] bank_err_valid;
  logic [          11:0] bank_err_type;
  logic [         151:0] bank_err_line;
  logic [          31:0] bank_err_syndrome;
  logic                  bank_scrub_pass;
  logic [ CL2_PEV_N-1:0] bank_perf_event;
  logic                  mnt_req_valid;
  logic [           2:0] mnt_req_op;
  logic [          37:0] mnt_req_line;
  logic [ CL2_SET_W-1:0] mnt_req_set;
  logic [           3:0] mnt_req_way;
  logic                  bank_mnt_take;
  logic                  bank_mnt_done;
  logic [           1:0] bank_mnt_status;
  logic                  bank_miss_valid;
  logic [           2:0] bank_miss_core;
  logic [          37:0] bank_miss_line;
  logic [           5:0] bank_mshr_used;

  cl2_bank #(
      .BANKS      (BANKS),
      .SETS       (SETS),
      .HAS_ECC    (HAS_ECC),
      .HAS_ATOMICS(HAS_ATOMICS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_bank_id      (2'(BANK_ID)),
      .bank_req_open    (bank_req_open),
      .bank_src_ok      (bank_src_ok),
      .xbar_req_valid   (xbar_req_valid),
      .xbar_req_src     (xbar_req_src),
      .xbar_req_opcode  (xbar_req_opcode),
      .xbar_req_addr    (xbar_req_addr),
      .xbar_req_txn     (xbar_req_txn),
      .xbar_req_amo_op  (xbar_req_amo_op),
      .xbar_req_amo_size(xbar_req_amo_size),
      .xbar_req_amo_data(xbar_req_amo_data),
      .xbar_req_wdata   (xbar_req_wdata),
      .xbar_req_wstrb   (xbar_req_wstrb),
      .bank_rspd_valid  (bank_rspd_valid),
      .bank_rspd_dest   (bank_rspd_dest),
      .bank_rspd_opcode (bank_rspd_opcode),
      .bank_rspd_status (bank_rspd_status),
      .bank_rspd_txn    (bank_rspd_txn),
      .bank_rspd_ctag   (bank_rspd_ctag),
      .bank_rspd_half   (bank_rspd_half),
      .bank_rspd_last   (bank_rspd_last),
      .bank_rspd_data   (bank_rspd_data),
      .bank_rspc_valid  (bank_rspc_valid),
      .bank_rspc_dest   (bank_rspc_dest),
      .bank_rspc_opcode (bank_rspc_opcode),
      .bank_rspc_status (bank_rspc_status),
      .bank_rspc_txn    (bank_rspc_txn),
      .bank_rspc_ctag   (bank_rspc_ctag),
      .xbar_rsp_free    (xbar_rsp_free),
      .xbar_wback_free  (xbar_wback_free),
      .bank_snp_valid   (bank_snp_valid),
      .bank_snp_core    (bank_snp_core),
      .bank_snp_opcode  (bank_snp_opcode),
      .bank_snp_addr    (bank_snp_addr),
      .bank_snp_stag    (bank_snp_stag),
      .xbar_snp_ready   (xbar_snp_ready),
      .bank_srsp_ready  (bank_srsp_ready),
      .xbar_srsp_valid  (xbar_srsp_valid),
      .xbar_srsp_core   (xbar_srsp_core),
      .xbar_srsp_opcode (xbar_srsp_opcode),
      .xbar_srsp_addr   (xbar_srsp_addr),
      .xbar_srsp_stag   (xbar_srsp_stag),
      .xbar_srsp_txn    (xbar_srsp_txn),
      .xbar_srsp_last   (xbar_srsp_last),
      .xbar_srsp_data   (xbar_srsp_data),
      .xbar_ack_valid   (xbar_ack_valid),
      .xbar_ack_tracker (xbar_ack_tracker),
      .bank_ar_valid    (bank_ar_valid),
      .bank_ar_line     (bank_ar_line),
      .bank_ar_half     (bank_ar_half),
      .bank_ar_mshr     (bank_ar_mshr),
      .axm_ar_ready     (axm_ar_ready),
      .axm_r_valid      (axm_r_valid),
      .axm_r_mshr       (axm_r_mshr),
      .axm_r_half       (axm_r_half),
      .axm_r_last       (axm_r_last),
      .axm_r_err        (axm_r_err),
      .axm_r_dec        (axm_r_dec),
      .axm_r_data       (axm_r_data),
      .bank_aw_valid    (bank_aw_valid),
      .bank_aw_line     (bank_aw_line),
      .axm_aw_ready     (axm_aw_ready),
      .bank_w_valid     (bank_w_valid),
      .bank_w_data      (bank_w_data),
      .bank_w_last      (bank_w_last),
      .axm_w_ready      (axm_w_ready),
      .ctl_part_mask    (ctl_part_mask),
      .ctl_mask_write   (ctl_mask_write),
      .ctl_scrub_interval(ctl_scrub_interval),
      .bank_init_done   (bank_init_done),
      .bank_err_valid   (bank_err_valid),
      .bank_err_type    (bank_err_type),
      .bank_err_line    (bank_err_line),
      .bank_err_syndrome(bank_err_syndrome),
      .bank_scrub_pass  (bank_scrub_pass),
      .bank_perf_event  (bank_perf_event),
      .mnt_req_valid    (mnt_req_valid),
      .mnt_req_op       (mnt_req_op),
      .mnt_req_line     (mnt_req_line),
      .mnt_req_set      (mnt_req_set),
      .mnt_req_way      (mnt_req_way),
      .bank_mnt_take    (bank_mnt_take),
      .bank_mnt_done    (bank_mnt_done),
      .bank_mnt_status  (bank_mnt_status),
      .bank_miss_valid  (bank_miss_valid),
      .bank_miss_core   (bank_miss_core),
      .bank_miss_line   (bank_miss_line),
      .bank_mshr_used   (bank_mshr_used)
  );

  // ENVIRONMENT
  bank_cfg cfg;
  bank_env env;
  longint reset_release;
  longint init_seen;

  initial begin
    cfg = new();
    cfg.banks = BANKS;
    cfg.sets = SETS;
    cfg.bank_id = BANK_ID;
    cfg.has_atomics = HAS_ATOMICS != 0;
    cfg.has_ecc = HAS_ECC != 0;
    cfg.sets_used = (SETS < 4) ? SETS : 4;
    cfg.load_plusargs();
    env = new(cfg);
    run();
  end

  // CYCLE LOOP
  // Bank outputs are read before the edge updates them and every drive is a
  // nonblocking assignment, so the bank sees a registered crossbar.
  always @(posedge clk) begin
    bank_pins pins;
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (reset_cycles >= 2 && (bank_rspd_valid || bank_rspc_valid || bank_snp_valid || bank_ar_valid || bank_aw_valid || bank_w_valid ||
          bank_err_valid != 0 || bank_init_done || bank_perf_event != 0 || bank_miss_valid || bank_mnt_take ||
          bank_mnt_done || bank_scrub_pass || bank_mshr_used != 0))
        finish_fail($sformatf("bank output valid or init_done high in reset at cycle %0d", cycle));
      drive_idle();
    end else begin
      pins = env.pins;
      // Like the crossbar, no slot is opened behind a grant at P0.
      pins.req_open = bank_req_open && !xbar_req_valid;
      pins.src_ok = bank_src_ok;
      pins.rspd_valid = bank_rspd_valid;
      pins.rspd_dest = bank_rspd_dest;
      pins.rspd_opcode = bank_rspd_opcode;
      pins.rspd_status = bank_rspd_status;
      pins.rspd_txn = bank_rspd_txn;
      pins.rspd_ctag = bank_rspd_ctag;
      pins.rspd_half = bank_rspd_half;
      pins.rspd_last = bank_rspd_last;
      pins.rspd_data = bank_rspd_data;
      pins.rspc_valid = bank_rspc_valid;
      pins.rspc_dest = bank_rspc_dest;
      pins.rspc_opcode = bank_rspc_opcode;
      pins.rspc_status = bank_rspc_status;
      pins.rspc_txn = bank_rspc_txn;
      pins.rspc_ctag = bank_rspc_ctag;
      pins.snp_valid = bank_snp_valid;
      pins.snp_core = bank_snp_core;
      pins.snp_opcode = bank_snp_opcode;
      pins.snp_addr = bank_snp_addr;
      pins.snp_stag = bank_snp_stag;
      pins.srsp_ready = bank_srsp_ready;
      pins.ar_valid = bank_ar_valid;
      pins.ar_line = bank_ar_line;
      pins.ar_half = bank_ar_half;
      pins.ar_mshr = bank_ar_mshr;
      pins.aw_valid = bank_aw_valid;
      pins.aw_line = bank_aw_line;
      pins.w_valid = bank_w_valid;
      pins.w_data = bank_w_data;
      pins.w_last = bank_w_last;
      pins.init_done = bank_init_done;
      pins.err_valid = bank_err_valid;
      pins.err_type = bank_err_type;
      pins.err_line = bank_err_line;
      pins.err_syndrome = bank_err_syndrome;
      pins.scrub_pass = bank_scrub_pass;
      pins.perf_event = bank_perf_event;
      pins.mnt_take = bank_mnt_take;
      pins.mnt_done = bank_mnt_done;
      pins.mnt_status = bank_mnt_status;
      pins.miss_valid = bank_miss_valid;
      pins.miss_core = bank_miss_core;
      pins.miss_line = bank_miss_line;
      pins.mshr_used = bank_mshr_used;

      env.tick(cycle);
      if (env.failed) finish_fail(env.fail_text);
      if (cycle > cfg.max_cycles) finish_fail($sformatf("cycle watchdog: %0d cycles", cycle));

      pins = env.pins;
      xbar_req_valid <= pins.req_valid;
      xbar_req_src <= pins.req_src;
      xbar_req_opcode <= pins.req_opcode;
      xbar_req_addr <= pins.req_addr;
      xbar_req_txn <= pins.req_txn;
      xbar_req_amo_op <= pins.req_amo_op;
      xbar_req_amo_size <= pins.req_amo_size;
      xbar_req_amo_data <= pins.req_amo_data;
      xbar_req_wdata <= pins.req_wdata;
      xbar_req_wstrb <= pins.req_wstrb;
      xbar_rsp_free <= pins.rsp_free;
      xbar_wback_free <= pins.wback_free;
      xbar_snp_ready <= pins.snp_ready;
      xbar_srsp_valid <= pins.srsp_valid;
      xbar_srsp_core <= pins.srsp_core;
      xbar_srsp_opcode <= pins.srsp_opcode;
      xbar_srsp_addr <= pins.srsp_addr;
      xbar_srsp_stag <= pins.srsp_stag;
      xbar_srsp_txn <= pins.srsp_txn;
      xbar_srsp_last <= pins.srsp_last;
      xbar_srsp_data <= pins.srsp_data;
      xbar_ack_valid <= pins.ack_valid;
      xbar_ack_tracker <= pins.ack_tracker;
      axm_ar_ready <= pins.ar_ready;
      axm_r_valid <= pins.r_valid;
      axm_r_mshr <= pins.r_mshr;
      axm_r_half <= pins.r_half;
      axm_r_last <= pins.r_last;
      axm_r_err <= pins.r_err;
      axm_r_dec <= pins.r_dec;
      axm_r_data <= pins.r_data;
      axm_aw_ready <= pins.aw_ready;
      axm_w_ready <= pins.w_ready;
      ctl_part_mask <= pins.part_mask;
      ctl_mask_write <= pins.mask_write;
      ctl_scrub_interval <= pins.scrub_interval;
      mnt_req_valid <= pins.mnt_valid;
      mnt_req_op <= pins.mnt_op;
      mnt_req_line <= pins.mnt_line;
      mnt_req_set <= CL2_SET_W'(pins.mnt_set);
      mnt_req_way <= pins.mnt_way;
    end
  end

  task automatic drive_idle();
    xbar_req_valid <= 0;
    xbar_req_src <= 0;
    xbar_req_opcode <= 0;
    xbar_req_addr <= 0;
    xbar_req_txn <= 0;
    xbar_req_amo_op <= 0;
    xbar_req_amo_size <= 0;
    xbar_req_amo_data <= 0;
    xbar_req_wdata <= 0;
    xbar_req_wstrb <= 0;
    xbar_rsp_free <= 0;
    xbar_wback_free <= 0;
    xbar_snp_ready <= 0;
    xbar_srsp_valid <= 0;
    xbar_srsp_core <= 0;
    xbar_srsp_opcode <= 0;
    xbar_srsp_addr <= 0;
    xbar_srsp_stag <= 0;
    xbar_srsp_txn <= 0;
    xbar_srsp_last <= 0;
    xbar_srsp_data <= 0;
    xbar_ack_valid <= 0;
    xbar_ack_tracker <= 0;
    axm_ar_ready <= 0;
    axm_r_valid <= 0;
    axm_r_mshr <= 0;
    axm_r_half <= 0;
    axm_r_last <= 0;
    axm_r_err <= 0;
    axm_r_dec <= 0;
    axm_r_data <= 0;
    axm_aw_ready <= 0;
    axm_w_ready <= 0;
    ctl_part_mask <= (env == null) ? '0 : env.pins.part_mask;
    ctl_mask_write <= 0;
    ctl_scrub_interval <= 0;
    mnt_req_valid <= 0;
    mnt_req_op <= 0;
    mnt_req_line <= 0;
    mnt_req_set <= 0;
    mnt_req_way <= 0;
  endtask

  function automatic void finish_fail(string text);
    $display("TEST FAILED: %s", text);
    if (env != null) env.report();
    $fatal(1, "%s", text);
  endfunction

  `include "bank_tests.svh"
  `include "bank_io_tests.svh"
  `include "bank_fix_tests.svh"
  `include "bank_srsp_tests.svh"

endmodule
