module ewh_mshr_fill_buffer
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_dat_in_t = ewh_pkg::fab_dat_in_t,
    localparam int unsigned Entries = Cfg.MshrEntries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned Slots = Cfg.FillBuffers,
    localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        fill_dat_valid_i,
    output logic        fill_dat_ready_o,
    input  fab_dat_in_t fill_dat_i,

    input logic [Entries-1:0]                entry_has_slot_i,
    input logic [Entries-1:0][SlotWidth-1:0] entry_slot_i,
    input logic [Entries-1:0]                entry_device_i,
    input logic [Entries-1:0]                entry_filled_i,

    output logic                  beat_accept_o,
    output logic [EntryWidth-1:0] beat_entry_o,
    output logic [ SlotWidth-1:0] beat_slot_o,
    output logic                  beat_complete_o,

    output logic [Slots-1:0]                   slot_valid_o,
    output logic [Slots-1:0][  EntryWidth-1:0] slot_entry_o,
    output logic [Slots-1:0][   LineWidth-1:0] slot_data_o,
    output logic [Slots-1:0][WordsPerLine-1:0] slot_poison_o,
    input  logic [Slots-1:0]                   slot_release_i,

    output logic                   install_valid_o,
    input  logic                   install_ready_i,
    output logic                   install_take_o,
    output logic  [ SlotWidth-1:0] install_slot_o,
    output logic  [EntryWidth-1:0] install_entry_o,
    output mesi_e                  install_grant_o
);

  logic [EntryWidth-1:0] beat_entry;
  logic beat_accept;
  logic [SlotWidth-1:0] beat_slot;
  logic [1:0] beat_mask;
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][EntryWidth-1:0] slot_entry_q;
  logic [Slots-1:0][1:0] slot_beats_q;
  mesi_e [Slots-1:0] slot_grant_q;
  logic [Slots-1:0][LineWidth-1:0] slot_data_q;
  logic [Slots-1:0][WordsPerLine-1:0] slot_poison_q;
  // verilator lint_off UNUSEDSIGNAL
  // only the index of the free slot is needed
  logic [Slots-1:0] slot_free_pick;
  // verilator lint_on UNUSEDSIGNAL
  logic [SlotWidth-1:0] slot_free_index;

  // fill beats
  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(Slots)
  ) u_slot_free (
      .bits_i (~slot_valid_q),
      .first_o(slot_free_pick),
      .index_o(slot_free_index)
  );

  assign beat_entry = fill_dat_i.txn[EntryWidth-1:0];
  assign fill_dat_ready_o = entry_has_slot_i[beat_entry] || (slot_valid_q != '1);
  assign beat_accept = fill_dat_valid_i && fill_dat_ready_o;
  assign beat_slot = entry_has_slot_i[beat_entry] ? entry_slot_i[beat_entry] : slot_free_index;

  // a device read is answered by a single beat
  always_comb begin
    beat_mask = slot_beats_q[beat_slot];
    if (!entry_has_slot_i[beat_entry]) begin
      beat_mask = '0;
    end
    if (entry_device_i[beat_entry]) begin
      beat_mask = 2'b11;
    end else begin
      beat_mask[fill_dat_i.beat] = 1'b1;
    end
  end

  assign beat_accept_o = beat_accept;
  assign beat_entry_o = beat_entry;
  assign beat_slot_o = beat_slot;
  assign beat_complete_o = beat_mask == 2'b11;

  // install of complete fills
  logic [Slots-1:0] install_request;
  logic [Slots-1:0] install_pick;
  logic [SlotWidth-1:0] install_slot;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      install_request[slot] = slot_valid_q[slot] && (slot_beats_q[slot] == 2'b11) &&
          entry_filled_i[slot_entry_q[slot]];
    end
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Slots)
  ) u_install_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(install_request),
      .accept_i(install_take_o),
      .gnt_o(install_pick),
      .gnt_index_o(install_slot)
  );

  assign install_valid_o = install_pick != '0;
  assign install_take_o  = install_valid_o && install_ready_i;
  assign install_slot_o  = install_slot;
  assign install_entry_o = slot_entry_q[install_slot];
  assign install_grant_o = slot_grant_q[install_slot];

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_entry_q <= '0;
      slot_beats_q <= '0;
      slot_grant_q <= {Slots{MesiI}};
    end else begin
      if (beat_accept) begin
        slot_valid_q[beat_slot] <= 1'b1;
        slot_entry_q[beat_slot] <= beat_entry;
        slot_beats_q[beat_slot] <= beat_mask;
        slot_grant_q[beat_slot] <= fill_dat_i.grant;
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_release_i[slot]) begin
          slot_valid_q[slot] <= 1'b0;
          slot_beats_q[slot] <= '0;
        end
      end
    end
  end

  // slot data
  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      slot_data_q[beat_slot][fill_dat_i.beat*BeatWidth+:BeatWidth] <= fill_dat_i.data;
      slot_poison_q[beat_slot][fill_dat_i.beat*WordsPerBeat+:WordsPerBeat] <= fill_dat_i.poison;
    end
  end

  assign slot_valid_o  = slot_valid_q;
  assign slot_entry_o  = slot_entry_q;
  assign slot_data_o   = slot_data_q;
  assign slot_poison_o = slot_poison_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i && entry_has_slot_i[beat_entry] |->
      !slot_beats_q[entry_slot_i[beat_entry]][fill_dat_i.beat]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_release_i & install_pick) == '0);
`endif

endmodule
