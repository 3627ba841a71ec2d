// RAM wrapper random check

module hm_ram_check #(
    parameter int unsigned Depth   = 2048,
    parameter int unsigned Width   = 80,
    parameter bit          TwoPort = 1'b1,
    parameter int unsigned Cycles  = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = hm_pkg::hm_clog2(Depth);

  logic                 en;
  logic                 we;
  logic                 wen;
  logic                 ren;
  logic [AddrWidth-1:0] addr;
  logic [AddrWidth-1:0] waddr;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] model      [Depth];
  logic [    Width-1:0] expected_q;
  logic                 check_q;
  int                   reads;

  if (TwoPort) begin : g_two_port
    hm_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .wen_i  (wen),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .ren_i  (ren),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end else begin : g_single_port
    hm_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  // Send half of the accesses to four words to make reads meet writes
  function automatic logic [AddrWidth-1:0] random_address();
    if ($urandom_range(1) == 0) begin
      return AddrWidth'($urandom_range(3) * (Depth / 4) + 1);
    end
    return AddrWidth'($urandom_range(Depth - 1));
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] wide;
    for (int i = 0; i < Width; i += 32) begin
      wide[i+:32] = $urandom;
    end
    return wide[Width-1:0];
  endfunction

  // Fill every word, then run random traffic
  initial begin
    done_o = 1'b0;
    {en, we, wen, ren} = '0;
    {addr, waddr, raddr, wdata} = '0;

    for (int i = 0; i < Depth; i++) begin
      @(negedge clk_i);
      {en, we, wen} = 3'b111;
      addr = AddrWidth'(i);
      waddr = AddrWidth'(i);
      wdata = random_word();
    end

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      wdata = random_word();
      if (TwoPort) begin
        wen   = 1'($urandom_range(1));
        waddr = random_address();
        ren   = $urandom_range(2) != 0;
        raddr = ($urandom_range(3) == 0) ? waddr : random_address();
      end else begin
        en    = $urandom_range(3) != 0;
        we    = 1'($urandom_range(1));
        addr  = random_address();
        wen   = en && we;
        waddr = addr;
        ren   = en && !we;
        raddr = addr;
      end
    end

    @(negedge clk_i);
    {en, wen, ren} = '0;
    repeat (3) @(negedge clk_i);
    $display("ramcheck: %s %0d x %0d, %0d reads, %0d errors", TwoPort ? "1r1w" : "sp  ", Depth,
             Width, reads, errors_o);
    if (reads == 0) begin
      errors_o++;
    end
    done_o = 1'b1;
  end

  // Model a read as taking the word from before any write of the same cycle
  always @(posedge clk_i) begin
    check_q <= ren;
    if (ren) begin
      expected_q <= model[raddr];
    end
    if (wen) begin
      model[waddr] <= wdata;
    end
  end

  // Compare every read
  initial begin
    errors_o = 0;
    reads = 0;
    check_q = 1'b0;
  end

  always @(negedge clk_i) begin
    if (check_q) begin
      reads++;
      if (rdata !== expected_q) begin
        errors_o++;
        if (errors_o <= 4) begin
          $display("ramcheck: %0d x %0d read %h, expected %h at %0t", Depth, Width, rdata,
                   expected_q, $time);
        end
      end
    end
  end

endmodule
