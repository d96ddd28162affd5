// Slot pool of one bank: busy flags, allocation order and the oldest eligible slot.
module cl2_io_age #(
    parameter integer SLOTS  = 4,
    parameter integer SLOT_W = 2
) (
    clk,
    rst_n,
    alloc_valid,
    free_mask,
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
  input wire [SLOTS-1:0] eligible;  // slots that may be picked, all busy
  output reg [SLOTS-1:0] slot_busy;
  output reg free_any;
  output reg [SLOT_W-1:0] free_slot;  // lowest free slot
  output reg pick_valid;
  output reg [SLOT_W-1:0] pick_slot;  // oldest eligible slot

  reg [SLOTS*SLOTS-1:0] older;  // [i*SLOTS+j] slot i was allocated before slot j
  reg [SLOTS-1:0] alloc_onehot;
  reg oldest;

  // LOWEST FREE SLOT
  always @(*) begin : lowest_free
    integer i;

    free_any  = 1'b0;
    free_slot = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_busy[i]) begin
        free_any  = 1'b1;
        free_slot = i[SLOT_W-1:0];
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      alloc_onehot[i] = alloc_valid && free_slot == i[SLOT_W-1:0];
    end
  end

  // OLDEST ELIGIBLE SLOT
  always @(*) begin : oldest_pick
    integer i;
    integer j;

    pick_valid = 1'b0;
    pick_slot  = {SLOT_W{1'b0}};
    oldest     = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      oldest = eligible[i];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (i != j && eligible[j] && !older[i*SLOTS+j]) begin
          oldest = 1'b0;
        end
      end
      if (oldest) begin
        pick_valid = 1'b1;
        pick_slot  = i[SLOT_W-1:0];
      end
    end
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
