// Clock, reset and initialization done of the I/O port testbench.
interface io_sys_if (
    input logic clk
);

  logic rst_n;
  logic init_done;

endinterface
