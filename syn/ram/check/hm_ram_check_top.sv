// RAM wrapper check over the shapes of the design

module hm_ram_check_top;

  // Shapes: flops, one macro, banks, slices, uneven depth and width
  localparam int unsigned NumShapes = 12;
  localparam int unsigned Depths[NumShapes] = '{
      2048,
      6144,
      8192,
      4096,
      512,
      128,
      32,
      16,
      2048,
      1024,
      3000,
      100
  };
  localparam int unsigned Widths[NumShapes] = '{80, 48, 16, 96, 256, 42, 256, 256, 64, 68, 20, 8};
  localparam bit TwoPorts[NumShapes] = '{1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0};

  logic                 clk;
  logic [NumShapes-1:0] done;
  int                   errors[NumShapes];
  int                   total;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar shape = 0; shape < NumShapes; shape++) begin : g_shape
    hm_ram_check #(
        .Depth  (Depths[shape]),
        .Width  (Widths[shape]),
        .TwoPort(TwoPorts[shape])
    ) u_check (
        .clk_i   (clk),
        .done_o  (done[shape]),
        .errors_o(errors[shape])
    );
  end

  // Wait for every shape and report
  initial begin
    wait (&done);
    total = 0;
    foreach (errors[shape]) begin
      total += errors[shape];
    end
    if (total != 0) begin
      $fatal(1, "ramcheck: FAIL, %0d errors", total);
    end
    $display("ramcheck: PASS, %0d shapes", NumShapes);
    $finish;
  end

endmodule
