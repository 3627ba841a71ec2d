// Gate-level reset check

`timescale 1ns / 1ps

module hm_gls_reset_tb;

  localparam realtime ClockPeriod = 10.416ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 64;

  // Ports of the netlist, generated from its module header
  `include "hm_gls_ports.vh"

  int unsigned cycle;
  int unsigned unknown_count;
  int unsigned checked_count;

  // Netlist under test
  `HM_GLS_TOP u_dut (.*);

  // Report one output if any of its bits is X or Z
  task automatic check_port(input string name, input logic parity);
    checked_count++;
    if (parity !== 1'b0 && parity !== 1'b1) begin
      unknown_count++;
      $display("gls: cycle %0d after reset, output %s has unknown bits", cycle, name);
    end
  endtask

  task automatic check_outputs();
    `include "hm_gls_check.vh"
  endtask

  // Free-running clock
  initial begin
    `HM_GLS_CLOCK = 1'b0;
    forever #(ClockPeriod / 2) `HM_GLS_CLOCK = ~`HM_GLS_CLOCK;
  end

  initial begin
    cycle = 0;
    unknown_count = 0;
    checked_count = 0;

    // Hold every input low, the resets included, while the flops start at X
    `include "hm_gls_hold.vh"
    $display("gls: inputs low, resets held for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge `HM_GLS_CLOCK);

    // Release the resets between clock edges
    #(ClockPeriod / 4);
    `include "hm_gls_release.vh"
    $display("gls: resets released, checking outputs for %0d cycles", CheckCycles);

    // Sample the outputs just before each rising edge
    repeat (CheckCycles) begin
      @(negedge `HM_GLS_CLOCK);
      cycle++;
      checked_count = 0;
      check_outputs();
    end

    if (checked_count == 0) begin
      $display("gls: FAIL, no output was checked");
    end else if (unknown_count == 0) begin
      $display("gls: PASS, %0d outputs known in every cycle after reset", checked_count);
    end else begin
      $display("gls: FAIL, %0d unknown output samples", unknown_count);
    end
    $finish;
  end

endmodule
