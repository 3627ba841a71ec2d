// Cut memory harness

module hm_cuts_formal
  import hm_pkg::*;
#(
    localparam hm_build_t Build = HmBuildSmall,
    localparam int unsigned NumBanks = 2,
    localparam int unsigned CutMemory = 4,
    localparam int unsigned CountWidth = 3
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input hm_cfg_slots_t                      cfg_slots_i,
    input logic                               bin_valid_i,
    input hm_bin_t                            bin_i,
    input logic                               desc_valid_i,
    input hm_desc_t                           desc_i,
    input logic                               cut_valid_i,
    input hm_cut_t                            cut_i,
    input logic          [      NumBanks-1:0] bank_release_i,
    input logic                               ch_rd_valid_i,
    input logic                               ch_rd_bank_i,
    input logic          [    HmBinWidth-1:0] ch_rd_bin_i,
    input logic          [HmBurstIdWidth-1:0] watch_burst_i
);

  hm_chest #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_slots_i   (cfg_slots_i),
      .bin_valid_i   (bin_valid_i),
      .bin_i         (bin_i),
      .desc_valid_i  (desc_valid_i),
      .desc_i        (desc_i),
      .cut_valid_i   (cut_valid_i),
      .cut_i         (cut_i),
      .bank_release_i(bank_release_i),
      .bank_free_o   (),
      .bank_valid_o  (),
      .bank_ready_o  (),
      .bank_burst_o  (),
      .bank_replay_o (),
      .bank_exp_o    (),
      .noise_var_o   (),
      .ch_rd_valid_i (ch_rd_valid_i),
      .ch_rd_bank_i  (ch_rd_bank_i),
      .ch_rd_bin_i   (ch_rd_bin_i),
      .ch_rd_data_o  (),
      .error_o       (),
      .check_fail_o  (),
      .check_burst_o ()
  );

  // Reset in the first cycle only. The flag starts from its declared value, which the solver
  // takes as the initial state.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Hold the watched burst for the whole trace
  logic [HmBurstIdWidth-1:0] watch_burst_q;

  always_ff @(posedge clk_i) begin
    watch_burst_q <= watch_burst_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (watch_burst_i == watch_burst_q);
    end
  end

  // Register each frame start as the unit does
  logic entry_q;
  logic entry_first_q;
  logic entry_replay_q;
  logic [HmBurstIdWidth-1:0] entry_burst_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_q <= 1'b0;
    end else begin
      entry_q <= bin_valid_i && bin_i.first;
    end
    entry_first_q  <= desc_i.kind == HmFrameCes1;
    entry_replay_q <= desc_i.replay;
    entry_burst_q  <= desc_i.burst_id;
  end

  // Count the cuts with none valid that follow one of the watched burst, and note a replayed
  // CES1 of another burst after it
  logic watch_cut_q;
  logic [CountWidth-1:0] cuts_after_q;
  logic forgot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_cut_q  <= 1'b0;
      cuts_after_q <= '0;
      forgot_q     <= 1'b0;
    end else begin
      if (entry_q && entry_first_q && entry_replay_q && entry_burst_q != watch_burst_i) begin
        forgot_q <= 1'b1;
      end
      if (cut_valid_i && cut_i.none_valid) begin
        if (cut_i.burst_id == watch_burst_i) begin
          watch_cut_q  <= 1'b1;
          cuts_after_q <= '0;
          forgot_q     <= 1'b0;
        end else if (cuts_after_q < CountWidth'(CutMemory)) begin
          cuts_after_q <= cuts_after_q + 1'b1;
        end
      end
    end
  end

  logic remembered;

  assign remembered = watch_cut_q && !forgot_q && cuts_after_q < CountWidth'(CutMemory);

  // Drop a replayed CES1 of the watched burst while its cut is among the last four
  a_replay_cut_remembered :
  assert property (@(posedge clk_i) !rst_ni || !(entry_q && entry_first_q && entry_replay_q
      && entry_burst_q == watch_burst_i && remembered) || u_dut.frame_cut);

  // Cut memory state behind the check above
  a_entry :
  assert property (@(posedge clk_i) !rst_ni || (entry_q == (u_dut.beat_valid_q && u_dut.beat_q.first)
      && entry_first_q == (u_dut.desc_q.kind == HmFrameCes1)
      && entry_replay_q == u_dut.desc_q.replay && entry_burst_q == u_dut.desc_q.burst_id));

  a_cut_slot :
  assert property (@(posedge clk_i) !rst_ni || !remembered
      || (u_dut.cut_seen_q[1][cuts_after_q[1:0]]
      && u_dut.cut_burst_q[1][cuts_after_q[1:0]] == watch_burst_i));

endmodule
