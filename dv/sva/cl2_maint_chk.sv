// Assertions for cl2_maint.
module cl2_maint_chk #(
    parameter int BANKS      = 4,
    parameter int SETS       = 512,
    parameter int PROGRESS_W = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic                  busy,
    input logic                  cmd_start,
    input logic                  flush_start,
    input logic                  flush_busy,
    input logic                  flush_end,
    input logic                  op_busy,
    input logic [     BANKS-1:0] req_valid,
    input logic [PROGRESS_W-1:0] progress,
    input logic                  op_done,
    input logic [     BANKS-1:0] op_bank_bit,
    input logic [     BANKS-1:0] fence_open,
    input logic [     BANKS-1:0] fence_close,
    input logic [     BANKS-1:0] fence_done
);

  localparam logic [PROGRESS_W-1:0] ALL_SETS = PROGRESS_W'(BANKS * SETS);

  a_no_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start || flush_start |-> !busy)
  else $error("cl2_maint: command started while busy or before initialization");

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_busy && flush_busy))
  else $error("cl2_maint: operation and flush at once");

  a_single_bank :
  assert property (@(posedge clk) disable iff (!rst_n) op_busy |-> $onehot0(req_valid))
  else $error("cl2_maint: single operation offered to two banks");

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> req_valid == '0)
  else $error("cl2_maint: operation offered before initialization");

  a_progress_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_busy && !flush_start |=> progress >= $past(
      progress
  ))
  else $error("cl2_maint: flush progress went down");

  a_progress_bound :
  assert property (@(posedge clk) disable iff (!rst_n) progress <= ALL_SETS)
  else $error("cl2_maint: flush progress beyond BANKS x SETS");

  a_progress_full_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) flush_end |=> progress == ALL_SETS)
  else $error("cl2_maint: flush ended before every set was finished");

  // WRITE FENCES
  // Every fence is opened at a start and closed once, and an operation or a
  // flush ends only on fence answers.
  logic [BANKS-1:0] fence_opened;
  logic [BANKS-1:0] fence_closed;
  logic [BANKS-1:0] fence_answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_opened   <= '0;
      fence_closed   <= '0;
      fence_answered <= '0;
    end else begin
      fence_opened   <= (fence_opened & ~fence_done) | fence_open;
      fence_closed   <= (fence_closed & ~fence_done) | fence_close;
      fence_answered <= flush_start ? '0 : fence_answered | fence_done;
    end
  end

  a_fence_close_opened :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fence_close & ~(fence_opened & ~fence_closed)) == '0)
  else $error("cl2_maint: fence closed without an open fence");

  a_fence_open_once :
  assert property (@(posedge clk) disable iff (!rst_n) (fence_open & fence_opened) == '0)
  else $error("cl2_maint: fence opened twice");

  a_op_ends_on_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_done |-> (fence_done & fence_closed & op_bank_bit) != '0)
  else $error("cl2_maint: operation ended without the answer of its fence");

  a_flush_ends_on_fences :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_end |-> (fence_answered | fence_done) == '1)
  else $error("cl2_maint: flush ended before every bank's fence answered");

endmodule

bind cl2_maint cl2_maint_chk #(
    .BANKS     (BANKS),
    .SETS      (SETS),
    .PROGRESS_W(PROGRESS_W)
) u_cl2_maint_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (ctl_init_done),
    .busy       (busy),
    .cmd_start  (cmd_start),
    .flush_start(flush_start),
    .flush_busy (flush_busy_q),
    .flush_end  (flush_end),
    .op_busy    (op_busy_q),
    .req_valid  (mnt_req_valid),
    .progress   (progress_q),
    .op_done    (op_done),
    .op_bank_bit(op_bank_bit),
    .fence_open (mnt_fence_open),
    .fence_close(mnt_fence_close),
    .fence_done (axm_fence_done)
);
