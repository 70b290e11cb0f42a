// Reset from an unknown state

`timescale 1ns / 1ps

module sbp_reset_x_tb;

  reg clk_i = 1'b0;
  reg rst_ni;

  `include "sbp_top_ports.vh"

  localparam integer ResetCycles = 16;
  localparam integer RunCycles = 1000;
  localparam integer RenameLanes = 2;
  localparam integer RenameRspWidth = `SBP_WIDTH_rename_rsp_o / RenameLanes;
  localparam integer Controls = 5 + RenameLanes;

  // Collect the control outputs
  // The rename hit is the top bit of each lane, and the APB response ends
  // with pready and pslverr.
  wire [Controls-1:0] controls;
  assign controls[0] = fetch_valid_o;
  assign controls[1] = fetch_flush_valid_o;
  assign controls[2] = vflush_valid_o;
  assign controls[3] = apb_rsp_o[1];
  assign controls[4] = apb_rsp_o[0];
  genvar lane;
  for (lane = 0; lane < RenameLanes; lane = lane + 1) begin : g_lane
    assign controls[5+lane] = rename_rsp_o[(lane+1)*RenameRspWidth-1];
  end

  function automatic [8*24-1:0] control_name(input integer index);
    case (index)
      0: control_name = "fetch_valid_o";
      1: control_name = "fetch_flush_valid_o";
      2: control_name = "vflush_valid_o";
      3: control_name = "apb pready";
      4: control_name = "apb pslverr";
      default: control_name = "rename hit";
    endcase
  endfunction

  always #1.5 clk_i = ~clk_i;

  integer cycle;
  integer index;
  integer unknown_cycles;
  integer first_unknown  [0:Controls-1];

  initial begin
    // Hold reset with idle inputs from the unknown power-up state
    rst_ni = 1'b0;
    clear_inputs();
    boot_addr_i = 'h1000;
    fetch_ready_i = 1'b1;
    unknown_cycles = 0;
    for (index = 0; index < Controls; index = index + 1) first_unknown[index] = -1;
    $display("reset_x: reset held for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(negedge clk_i);
    $display("reset_x: controls at the end of reset %b", controls);
    rst_ni = 1'b1;

    // Check every control output in the middle of every cycle after reset
    for (cycle = 0; cycle < RunCycles; cycle = cycle + 1) begin
      @(negedge clk_i);
      if (^controls === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        for (index = 0; index < Controls; index = index + 1) begin
          if (controls[index] === 1'bx && first_unknown[index] < 0) begin
            first_unknown[index] = cycle;
            $display("reset_x: %0s (control %0d) unknown in cycle %0d after reset", control_name(
                     index), index, cycle);
          end
        end
      end
      if (cycle % 200 == 0) $display("reset_x: cycle %0d, controls %b", cycle, controls);
    end

    if (unknown_cycles == 0) begin
      $display("reset_x: PASSED, %0d controls known in all %0d cycles after reset", Controls,
               RunCycles);
    end else begin
      $display("reset_x: FAILED, a control was unknown in %0d of %0d cycles after reset",
               unknown_cycles, RunCycles);
    end
    $finish;
  end

endmodule
