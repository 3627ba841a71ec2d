// Channel bank ownership harness

module hm_chest_formal
  import hm_pkg::*;
#(
    localparam hm_build_t Build = HmBuildSmall,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned NumBanks = 2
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
    input logic          [HmBurstIdWidth-1:0] watch_burst_i,
    input logic                               watch_replay_i
);

  logic [NumBanks-1:0] bank_valid;
  logic [NumBanks-1:0][HmBurstIdWidth-1:0] bank_burst;
  logic [NumBanks-1:0] bank_replay;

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
      .bank_valid_o  (bank_valid),
      .bank_ready_o  (),
      .bank_burst_o  (bank_burst),
      .bank_replay_o (bank_replay),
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
  logic watch_replay_q;

  always_ff @(posedge clk_i) begin
    watch_burst_q  <= watch_burst_i;
    watch_replay_q <= watch_replay_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (watch_burst_i == watch_burst_q && watch_replay_i == watch_replay_q);
    end
  end

  // Send the watched burst's CES1 once
  logic watch_ces1;
  logic watch_seen_q;

  assign watch_ces1 = bin_valid_i && bin_i.first && desc_i.kind == HmFrameCes1
      && desc_i.burst_id == watch_burst_i && desc_i.replay == watch_replay_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_seen_q <= 1'b0;
    end else if (watch_ces1) begin
      watch_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (watch_seen_q) begin
      assume (!watch_ces1);
    end
  end

  // Remember the previous owners
  logic checking_q;
  logic [NumBanks-1:0] valid_q;
  logic [NumBanks-1:0][HmBurstIdWidth-1:0] burst_q;
  logic [NumBanks-1:0] replay_q;

  always_ff @(posedge clk_i) begin
    checking_q <= rst_ni;
    valid_q <= bank_valid;
    burst_q <= bank_burst;
    replay_q <= bank_replay;
  end

  // Keep a bank's owner from CES1 until its release
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_owner_stable :
    assert property (@(posedge clk_i) !checking_q || !rst_ni || !valid_q[b] || !bank_valid[b]
        || (bank_burst[b] == burst_q[b] && bank_replay[b] == replay_q[b]));
  end

  // Register each frame start as the unit does
  logic entry_q;
  logic entry_first_q;
  logic entry_data_q;
  logic entry_replay_q;
  logic [HmBurstIdWidth-1:0] entry_burst_q;
  logic [NumBanks-1:0] data_seen_q;
  logic [NumBanks-1:0] stale_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_q <= 1'b0;
    end else begin
      entry_q <= bin_valid_i && bin_i.first;
    end
    entry_first_q  <= desc_i.kind == HmFrameCes1;
    entry_data_q   <= desc_i.kind == HmFrameData;
    entry_replay_q <= desc_i.replay;
    entry_burst_q  <= desc_i.burst_id;
  end

  // Note a data frame of each bank's burst, and a CES1 of another burst in its context
  for (genvar b = 0; b < NumBanks; b++) begin : g_stale
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !bank_valid[b]) begin
        data_seen_q[b] <= 1'b0;
      end else if (entry_q && entry_data_q && entry_burst_q == bank_burst[b]
          && entry_replay_q == bank_replay[b]) begin
        data_seen_q[b] <= 1'b1;
      end
      stale_q[b] <= rst_ni && entry_q && entry_first_q && bank_valid[b] && !data_seen_q[b]
          && bank_replay[b] == entry_replay_q && bank_burst[b] != entry_burst_q;
    end

    // Free a bank that no data frame reached at the CES1 of another burst in its context
    a_stale_freed :
    assert property (@(posedge clk_i) !rst_ni || !stale_q[b] || !bank_valid[b]);
  end

  // Give a burst at most one bank
  a_one_bank :
  assert property (@(posedge clk_i) !rst_ni || !(bank_valid[0] && bank_valid[1]
      && bank_burst[0] == watch_burst_i && bank_replay[0] == watch_replay_i
      && bank_burst[1] == watch_burst_i && bank_replay[1] == watch_replay_i));

endmodule
