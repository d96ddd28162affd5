// Response slot counters of the I/O port, which hand back one slot per bank and cycle.
module cl2_io_free #(
    parameter integer BANKS = 4
) (
    clk,
    rst_n,
    xbar_rspd_valid,
    bank_rspd_last,
    xbar_rspc_valid,
    iop_rsp_free
);

  localparam integer FREE_W = 2;  // response slots owed to a bank

  input wire clk;
  input wire rst_n;
  input wire [BANKS-1:0] xbar_rspd_valid;
  input wire [BANKS-1:0] bank_rspd_last;
  input wire [BANKS-1:0] xbar_rspc_valid;
  output reg [BANKS-1:0] iop_rsp_free;

  // Every response is taken in the cycle it arrives. A bank can finish a
  // data message and a control message in one cycle, so frees owed to a bank
  // are counted and handed back one per cycle.
  reg [BANKS*FREE_W-1:0] free_owed;

  always @(posedge clk or negedge rst_n) begin : response_free
    integer b;
    reg [FREE_W:0] owed;

    if (!rst_n) begin
      free_owed    <= {(BANKS * FREE_W) {1'b0}};
      iop_rsp_free <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        owed = {1'b0, free_owed[b*FREE_W+:FREE_W]}
            + {{FREE_W{1'b0}}, xbar_rspd_valid[b] && bank_rspd_last[b]}
            + {{FREE_W{1'b0}}, xbar_rspc_valid[b]};
        iop_rsp_free[b] <= owed != {(FREE_W + 1) {1'b0}};
        if (owed != {(FREE_W + 1) {1'b0}}) begin
          owed = owed - 1'b1;
        end
        free_owed[b*FREE_W+:FREE_W] <= owed[FREE_W-1:0];
      end
    end
  end

endmodule
