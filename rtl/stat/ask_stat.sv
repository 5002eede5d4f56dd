// Per-VLAN, per-ID and per-aggregate 64-bit counters with a snapshot and clear command.
module ask_stat
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      cls_stat_desc_valid,
    input  cls_desc_t                                 cls_stat_desc,
    input  logic                                      pol_stat_result_valid,
    input  pol_result_t                               pol_stat_result,
    input  logic          [      NUM_PORTS-1:0]       tl_stat_charge_valid,
    input  charge_event_t [      NUM_PORTS-1:0]       tl_stat_charge,
    input  logic                                      csr_stat_cmd_valid,
    input  stat_cmd_t                                 csr_stat_cmd,
    output logic                                      stat_csr_done,
    output logic          [STAT_DATA_WORDS-1:0][31:0] stat_csr_data,
    output logic                                      stat_csr_init_done
);

  // FRAMES WAITING FOR THEIR COLOR
  // Descriptors come at most one per four cycles and the color follows eight
  // cycles later, so two entries are enough. Frames with an invalid VLAN row
  // get no color and are not counted.
  localparam int unsigned WAIT_SLOTS = 2;

  typedef struct packed {
    logic [VID_W-1:0] vid;
    logic [LEN_W-1:0] length;
  } waiting_frame_t;

  waiting_frame_t             waiting_q       [WAIT_SLOTS];
  logic                       waiting_push;
  logic                       waiting_write_q;
  logic                       waiting_read_q;
  logic                       update_am1;
  stat_update_t               update_info_am1;
  logic                       agg_update_am1;
  logic           [AGG_W-1:0] agg_index_am1;
  color_e                     counted_color;

  assign waiting_push = cls_stat_desc_valid && !cls_stat_desc.drop;

  // A red frame that is not dropped leaves re-marked and counts as yellow.
  assign counted_color = ((pol_stat_result.color == COLOR_RED) && !pol_stat_result.drop) ?
      COLOR_YELLOW : pol_stat_result.color;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_write_q <= 1'b0;
      waiting_read_q  <= 1'b0;
      update_am1      <= 1'b0;
      agg_update_am1  <= 1'b0;
    end else begin
      if (waiting_push) begin
        waiting_write_q <= !waiting_write_q;
      end
      if (pol_stat_result_valid) begin
        waiting_read_q <= !waiting_read_q;
      end
      update_am1 <= pol_stat_result_valid;
      agg_update_am1 <= pol_stat_result_valid && pol_stat_result.agg_red;
    end
  end

  always_ff @(posedge clk) begin
    if (waiting_push) begin
      waiting_q[waiting_write_q] <= '{vid: cls_stat_desc.vid, length: cls_stat_desc.length};
    end
    if (pol_stat_result_valid) begin
      update_info_am1 <= '{
          vid: waiting_q[waiting_read_q].vid,
          color: counted_color,
          length: waiting_q[waiting_read_q].length
      };
      agg_index_am1 <= pol_stat_result.agg;
    end
  end

  // COMMAND
  // A command acts from the cycle it arrives in, and stays until its table answers.
  logic      command_pending_q;
  stat_cmd_t command_q;
  logic      command_active;
  stat_cmd_t command_now;
  logic      command_done;

  assign command_active = csr_stat_cmd_valid || command_pending_q;
  assign command_now = csr_stat_cmd_valid ? csr_stat_cmd : command_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending_q <= 1'b0;
      command_q <= '0;
    end else begin
      command_pending_q <= command_active && !command_done;
      if (csr_stat_cmd_valid) begin
        command_q <= csr_stat_cmd;
      end
    end
  end

  // PER-VLAN COUNTERS
  logic                         vlan_cmd_done;
  stat_pair_t [STAT_COLORS-1:0] vlan_cmd_snapshot;
  logic                         vlan_init_done;

  ask_stat_bank #(
      .ENTRIES(NUM_VLANS),
      .INDEX_W(VID_W),
      .RAMS   (STAT_COLORS)
  ) u_vlan (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .intake_bank_update_valid (update_am1),
      .intake_bank_update_index (update_info_am1.vid),
      .intake_bank_update_ram   (update_info_am1.color),
      .intake_bank_update_length(update_info_am1.length),
      .cmd_bank_valid           (command_active && (command_now.table_id == STAT_VLAN)),
      .cmd_bank_index           (command_now.row[VID_W-1:0]),
      .cmd_bank_clear           (command_now.clear),
      .bank_cmd_done            (vlan_cmd_done),
      .bank_cmd_snapshot        (vlan_cmd_snapshot),
      .bank_init_done           (vlan_init_done)
  );

  // PER-ID COUNTERS, ONE BANK PER PORT
  logic       [NUM_PORTS-1:0] grant_cmd_done;
  stat_pair_t [NUM_PORTS-1:0] grant_cmd_snapshot;
  logic       [NUM_PORTS-1:0] grant_init_done;
  stat_pair_t                 grant_snapshot;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bank
    logic bank_selected;

    assign bank_selected = command_active && (command_now.table_id == STAT_GRANT) &&
        (32'(command_now.row[ALLOC_W+:PORT_W]) == p);

    ask_stat_grant #(
        .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
    ) u_grant (
        .clk                  (clk),
        .rst_n                (rst_n),
        .tl_grant_charge_valid(tl_stat_charge_valid[p]),
        .tl_grant_charge_alloc(tl_stat_charge[p].alloc),
        .tl_grant_charge_words(tl_stat_charge[p].words),
        .cmd_grant_valid      (bank_selected),
        .cmd_grant_alloc      (command_now.row[ALLOC_W-1:0]),
        .cmd_grant_clear      (command_now.clear),
        .grant_cmd_done       (grant_cmd_done[p]),
        .grant_cmd_snapshot   (grant_cmd_snapshot[p]),
        .grant_init_done      (grant_init_done[p])
    );
  end

  always_comb begin
    grant_snapshot = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grant_cmd_done[p]) begin
        grant_snapshot = grant_cmd_snapshot[p];
      end
    end
  end

  // PER-AGGREGATE COUNTERS
  // The register block rejects a row at or above 128 * NUM_PORTS, so the row
  // is not range-checked here.
  logic       agg_cmd_done;
  stat_pair_t agg_cmd_snapshot;
  logic       agg_init_done;

  ask_stat_bank #(
      .ENTRIES(TERMS_PER_PORT * NUM_PORTS),
      .INDEX_W(AGG_W),
      .RAMS   (1)
  ) u_agg (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .intake_bank_update_valid (agg_update_am1),
      .intake_bank_update_index (agg_index_am1),
      .intake_bank_update_ram   (1'b0),
      .intake_bank_update_length(update_info_am1.length),
      .cmd_bank_valid           (command_active && (command_now.table_id == STAT_AGG)),
      .cmd_bank_index           (command_now.row[AGG_W-1:0]),
      .cmd_bank_clear           (command_now.clear),
      .bank_cmd_done            (agg_cmd_done),
      .bank_cmd_snapshot        (agg_cmd_snapshot),
      .bank_init_done           (agg_init_done)
  );

  assign command_done = vlan_cmd_done || (|grant_cmd_done) || agg_cmd_done;

  // SNAPSHOT REGISTERS
  stat_pair_t [STAT_COLORS-1:0] snapshot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (vlan_cmd_done) begin
      snapshot_q <= vlan_cmd_snapshot;
    end else if (|grant_cmd_done) begin
      snapshot_q <= $bits(snapshot_q)'(grant_snapshot);
    end else if (agg_cmd_done) begin
      snapshot_q <= $bits(snapshot_q)'(agg_cmd_snapshot);
    end
  end

  assign stat_csr_data = snapshot_q;
  assign stat_csr_done = command_done;
  assign stat_csr_init_done = vlan_init_done && (&grant_init_done) && agg_init_done;

endmodule
