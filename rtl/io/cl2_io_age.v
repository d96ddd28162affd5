// Slot pool of one bank: busy flags, allocation order and the oldest eligible slot.
module cl2_io_age #(
    parameter integer SLOTS  = 4,
    parameter integer SLOT_W = 2
) (
    clk,
    rst_n,
    alloc_valid,
    free_mask,
    reuse_valid,
    reuse_slot,
    eligible,
    slot_busy,
    free_any,
    free_slot,
    pick_valid,
    pick_slot
);

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;  // free_slot is taken in this cycle
  input wire [SLOTS-1:0] free_mask;  // slots released in this cycle
  input wire reuse_valid;  // reuse_slot is in free_mask and may be taken again
  input wire [SLOT_W-1:0] reuse_slot;
  input wire [SLOTS-1:0] eligible;  // slots that may be picked, all busy
  output reg [SLOTS-1:0] slot_busy;
  output reg free_any;
  output reg [SLOT_W-1:0] free_slot;  // lowest free slot
  output reg pick_valid;
  output reg [SLOT_W-1:0] pick_slot;  // oldest eligible slot

  reg [SLOTS*SLOTS-1:0] older;  // [i*SLOTS+j] slot i was allocated before slot j
  reg [SLOTS-1:0] alloc_onehot;
  reg [SLOTS-1:0] free_before;  // a lower slot is free
  reg [SLOTS-1:0] free_onehot;
  reg [SLOTS-1:0] oldest;
  reg [SLOTS-1:0] reuse_onehot;
  reg idle_any;  // a slot is free before this cycle's release

  // LOWEST FREE SLOT
  // A slot released in this cycle is handed out only when no other slot is
  // free. Its release comes late in the cycle, so it is kept off the search.
  always @(*) begin : lowest_free
    integer i;
    integer span;

    free_before = ~slot_busy << 1;
    for (span = 1; span < SLOTS; span = span * 2) begin
      free_before = free_before | (free_before << span);
    end
    free_onehot = ~slot_busy & ~free_before;
    idle_any = slot_busy != {SLOTS{1'b1}};
    free_any = idle_any || reuse_valid;
    free_slot = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      free_slot = free_slot | (i[SLOT_W-1:0] & {SLOT_W{free_onehot[i]}});
      reuse_onehot[i] = reuse_slot == i[SLOT_W-1:0];
    end
    if (!idle_any) begin
      free_slot = reuse_slot;
    end
    alloc_onehot = (idle_any ? free_onehot : reuse_onehot) & {SLOTS{alloc_valid}};
  end

  // OLDEST ELIGIBLE SLOT
  // Busy slots are in a total order, so at most one slot is oldest.
  always @(*) begin : oldest_pick
    integer i;
    integer j;

    pick_slot = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      oldest[i] = eligible[i];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (i != j && eligible[j] && !older[i*SLOTS+j]) begin
          oldest[i] = 1'b0;
        end
      end
      pick_slot = pick_slot | (i[SLOT_W-1:0] & {SLOT_W{oldest[i]}});
    end
    pick_valid = oldest != {SLOTS{1'b0}};
  end

  // STATE
  // An allocated slot is younger than every other slot. Bits of free slots
  // are stale and are rewritten when the slot is allocated.
  always @(posedge clk or negedge rst_n) begin : pool_state
    integer i;
    integer j;

    if (!rst_n) begin
      slot_busy <= {SLOTS{1'b0}};
      older     <= {(SLOTS * SLOTS) {1'b0}};
    end else begin
      slot_busy <= (slot_busy & ~free_mask) | alloc_onehot;
      for (i = 0; i < SLOTS; i = i + 1) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (i != j && alloc_onehot[j]) begin
            older[i*SLOTS+j] <= 1'b1;
          end else if (i != j && alloc_onehot[i]) begin
            older[i*SLOTS+j] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
