// Command processor

module hn_cmd
  import hn_pkg::*;
  import hn_cmd_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic clk,
    input logic rst_n,

    input  hn_ring_cfg_t                      regs_cmd_ring_cfg,
    input  logic                              regs_cmd_doorbell_valid,
    input  logic           [RING_INDEX_W-1:0] regs_cmd_doorbell_tail,
    input  logic                              regs_cmd_abort,
    input  logic                              regs_cmd_clear_overflow,
    input  logic                              regs_cmd_clear_record_error,
    output hn_cmd_status_t                    cmd_regs_status,
    output logic           [  IRQ_CAUSES-1:0] cmd_regs_irq_event,
    output logic                              cmd_regs_layer_active,

    // DMA
    output logic                     cmd_dma_read_valid,
    input  logic                     dma_cmd_read_ready,
    output hn_dma_read_cmd_t         cmd_dma_read_cmd,
    output logic                     cmd_dma_write_valid,
    input  logic                     dma_cmd_write_ready,
    output hn_dma_write_cmd_t        cmd_dma_write_cmd,
    input  logic                     dma_cmd_read_done_valid,
    input  hn_dma_rsp_t              dma_cmd_read_done,
    input  logic                     dma_cmd_write_done_valid,
    input  hn_dma_rsp_t              dma_cmd_write_done,
    input  logic                     dma_cmd_desc_valid,
    input  hn_desc_beat_t            dma_cmd_desc_beat,
    input  logic                     dma_cmd_sem_valid,
    input  logic              [31:0] dma_cmd_sem_value,
    output logic                     cmd_dma_cancel_valid,
    output hn_seq_t                  cmd_dma_cancel_seq,
    input  logic                     dma_cmd_idle,

    // Unit configurations
    output logic            [MESH_DIM*MESH_DIM-1:0] cmd_cluster_cfg_valid,
    input  logic            [MESH_DIM*MESH_DIM-1:0] cluster_cmd_cfg_ready,
    output hn_cluster_cfg_t [MESH_DIM*MESH_DIM-1:0] cmd_cluster_cfg,
    output logic                                    cmd_act_mesh_cfg_valid,
    input  logic                                    act_mesh_cmd_cfg_ready,
    output hn_mesh_cfg_t                            cmd_act_mesh_cfg,
    output logic                                    cmd_weight_mesh_cfg_valid,
    input  logic                                    weight_mesh_cmd_cfg_ready,
    output hn_mesh_cfg_t                            cmd_weight_mesh_cfg,
    output logic                                    cmd_feeder_cfg_valid,
    input  logic                                    feeder_cmd_cfg_ready,
    output hn_feeder_cfg_t                          cmd_feeder_cfg,
    output logic                                    cmd_wpath_cfg_valid,
    input  logic                                    wpath_cmd_cfg_ready,
    output hn_wpath_cfg_t                           cmd_wpath_cfg,
    output logic                                    cmd_post_cfg_valid,
    input  logic                                    post_cmd_cfg_ready,
    output hn_post_cfg_t                            cmd_post_cfg,
    output logic                                    cmd_psum_cfg_valid,
    input  logic                                    psum_cmd_cfg_ready,
    output hn_psum_cfg_t                            cmd_psum_cfg,

    // Layer progress
    input logic feeder_cmd_done,
    input logic wpath_cmd_done,
    input logic post_cmd_done,
    input logic psum_cmd_done,

    // Uncorrectable buffer words used for a live layer
    input logic             feeder_cmd_ecc_valid,
    input hn_gb_ecc_fault_t feeder_cmd_ecc,
    input logic             psum_cmd_ecc_valid,
    input hn_gb_ecc_fault_t psum_cmd_ecc,
    input logic             post_cmd_ecc_valid,
    input hn_gb_ecc_fault_t post_cmd_ecc,

    // Data sources stop, flush
    output logic cmd_sources_stop,
    output logic cmd_flush,
    output logic cmd_flush_next,

    // Power
    output logic [MESH_DIM*MESH_DIM-1:0] cmd_power_cluster_hold,
    output logic [         GB_BANKS-1:0] cmd_power_bank_hold,
    output logic                         cmd_power_wake
);

  localparam int LoadW = $clog2(LOADS);

  // Fault sequence controls
  logic fault_active;
  logic fault_clear;
  logic fault_ready;
  hn_cmd_record_req_t fault_record;
  logic fault_record_valid;
  hn_cmd_record_req_t fault_record_out;
  logic fault_job_skip;
  logic issue_busy;
  logic records_writing;

  // Jobs
  logic job_valid;
  logic [JOB_SEQ_W-1:0] job_seq;
  logic [RING_INDEX_W-1:0] job_end;
  logic [RING_INDEX_W-1:0] ring_head;
  logic job_fetch_done;
  logic fetch_advance;
  logic job_retire;
  logic overflow_error;
  logic [STATUS_JOBS_W-1:0] jobs_queued;
  logic [RING_INDEX_W-1:0] ring_tail;
  logic overflow_event;

  hn_cmd_jobs u_jobs (
      .clk           (clk),
      .rst_n         (rst_n),
      .doorbell_valid(regs_cmd_doorbell_valid),
      .doorbell_tail (regs_cmd_doorbell_tail),
      .clear_overflow(regs_cmd_clear_overflow),
      .ring_size     (regs_cmd_ring_cfg.ring_size),
      .job_valid     (job_valid),
      .job_seq       (job_seq),
      .job_end       (job_end),
      .ring_head     (ring_head),
      .job_fetch_done(job_fetch_done),
      .fetch_advance (fetch_advance),
      .job_retire    (job_retire),
      .job_skip      (fault_job_skip),
      .overflow_error(overflow_error),
      .jobs_queued   (jobs_queued),
      .ring_tail     (ring_tail),
      .overflow_event(overflow_event),
      .wake          (cmd_power_wake)
  );

  // Fetch and descriptor store
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] slot_fetching;
  logic [SLOTS-1:0] slot_blocked;
  logic alloc_valid;
  logic [SLOT_W-1:0] alloc_slot;
  hn_seq_t alloc_seq;
  logic [RING_INDEX_W-1:0] alloc_ring_index;
  logic alloc_last;
  logic fetch_request;
  logic fetch_grant;
  hn_seq_t fetch_seq;
  logic [AXI_ADDR_W-1:0] fetch_address;
  logic [SLOTS-1:0][DESC_BEATS-1:0] beat_arrived;
  logic [SLOTS-1:0] head_arrived;
  hn_desc_flags_t [SLOTS-1:0] head_flags;
  logic [SLOTS-1:0][AXI_ADDR_W-1:0] head_weight_address;
  logic [SLOTS-1:0][31:0] head_weight_bytes;
  logic [SLOTS-1:0] head_weight_ok;
  logic issue_ram_valid;
  logic [DESC_RAM_ADDR_W-1:0] issue_ram_addr;
  logic issue_ram_parity;
  logic issue_ram_grant;
  logic decode_ram_valid;
  logic [DESC_RAM_ADDR_W-1:0] decode_ram_addr;
  logic decode_ram_grant;
  logic ram_data_valid;
  logic ram_data_for_issue;
  logic [AXI_DATA_W-1:0] ram_data;

  hn_cmd_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (fault_clear),
      .ring_base          (regs_cmd_ring_cfg.ring_base),
      .ring_size          (regs_cmd_ring_cfg.ring_size),
      .ring_enable        (regs_cmd_ring_cfg.enable),
      .job_valid          (job_valid),
      .job_seq            (job_seq),
      .ring_head          (ring_head),
      .job_end            (job_end),
      .job_fetch_done     (job_fetch_done),
      .fetch_block        (fault_active || (slot_blocked != '0)),
      .fetch_advance      (fetch_advance),
      .slot_free          (slot_free),
      .alloc_valid        (alloc_valid),
      .alloc_slot         (alloc_slot),
      .alloc_seq          (alloc_seq),
      .alloc_ring_index   (alloc_ring_index),
      .alloc_last         (alloc_last),
      .read_request       (fetch_request),
      .read_grant         (fetch_grant),
      .read_seq           (fetch_seq),
      .read_address       (fetch_address),
      .dma_cmd_desc_valid (dma_cmd_desc_valid),
      .dma_cmd_desc_beat  (dma_cmd_desc_beat),
      .slot_fetching      (slot_fetching),
      .beat_arrived       (beat_arrived),
      .head_arrived       (head_arrived),
      .head_flags         (head_flags),
      .head_weight_address(head_weight_address),
      .head_weight_bytes  (head_weight_bytes),
      .head_weight_ok     (head_weight_ok),
      .issue_read_valid   (issue_ram_valid),
      .issue_read_addr    (issue_ram_addr),
      .issue_read_parity  (issue_ram_parity),
      .issue_read_grant   (issue_ram_grant),
      .decode_read_valid  (decode_ram_valid),
      .decode_read_addr   (decode_ram_addr),
      .decode_read_grant  (decode_ram_grant),
      .ram_data_valid     (ram_data_valid),
      .ram_data_for_issue (ram_data_for_issue),
      .ram_data           (ram_data)
  );

  // Decode and validation
  logic config_free;
  hn_layer_t config_layer;
  hn_mapping_t config_mapping;
  hn_placement_t [MAX_CLUSTERS-1:0] config_placements;
  logic capture_valid;
  logic [DESC_BEAT_W-1:0] capture_beat;
  logic [AXI_DATA_W-1:0] capture_data;
  logic verdict_valid;
  logic [SLOT_W-1:0] verdict_slot;
  logic verdict_legal;
  hn_fault_field_e verdict_field;
  hn_cmd_summary_t verdict_summary;
  logic [SB_REGIONS-1:0] verdict_used;
  logic decode_busy;
  logic early_clusters;
  logic [SB_REGIONS-1:0] early_regions;

  hn_cmd_decode #(
      .MESH_DIM(MESH_DIM)
  ) u_decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (fault_clear),
      .restart_slot      (alloc_slot),
      .slot_fetching     (slot_fetching),
      .slot_blocked      (slot_blocked),
      .head_arrived      (head_arrived),
      .head_flags        (head_flags),
      .beat_arrived      (beat_arrived),
      .config_free       (config_free),
      .read_valid        (decode_ram_valid),
      .read_addr         (decode_ram_addr),
      .read_grant        (decode_ram_grant),
      .ram_data_valid    (ram_data_valid),
      .ram_data_for_issue(ram_data_for_issue),
      .ram_data          (ram_data),
      .capture_valid     (capture_valid),
      .capture_beat      (capture_beat),
      .capture_data      (capture_data),
      .layer             (config_layer),
      .mapping           (config_mapping),
      .placements        (config_placements),
      .verdict_valid     (verdict_valid),
      .verdict_slot      (verdict_slot),
      .verdict_legal     (verdict_legal),
      .verdict_field     (verdict_field),
      .verdict_summary   (verdict_summary),
      .verdict_used      (verdict_used),
      .busy              (decode_busy),
      .early_clusters    (early_clusters),
      .early_regions     (early_regions)
  );

  // Phases
  logic [MESH_DIM*MESH_DIM-1:0] phase_cluster_hold;
  logic [SLOT_W-1:0] head_slot;
  logic slot_handoff;
  logic [SLOTS-1:0] tail_used;
  logic [SLOT_W-1:0] tail_head;
  logic slot_retire;
  logic [SLOTS-1:0] ecc_fault_set;
  hn_cmd_fault_t [SLOTS-1:0] ecc_fault;
  logic [SLOTS-1:0] ecc_tail_fault_set;
  hn_cmd_fault_t [SLOTS-1:0] ecc_tail_fault;
  logic phase_busy;
  logic weights_request;
  logic weights_grant;
  hn_seq_t weights_seq;
  logic [AXI_ADDR_W-1:0] weights_address;
  logic [31:0] weights_bytes;
  logic sem_read_request;
  logic sem_read_grant;
  hn_seq_t sem_read_seq;
  logic [AXI_ADDR_W-1:0] sem_read_address;
  logic load_request;
  logic load_grant;
  hn_seq_t load_seq;
  logic [SLOT_W-1:0] load_slot;
  logic [LoadW-1:0] load_xfer;
  logic store_request;
  logic store_grant;
  hn_seq_t store_seq;
  logic [SLOT_W-1:0] store_slot;
  logic signal_request;
  logic signal_grant;
  hn_seq_t signal_seq;
  logic [AXI_ADDR_W-1:0] signal_address;
  logic [31:0] signal_value;
  logic sb_insert_valid;
  logic [SLOT_W-1:0] sb_insert_slot;
  logic [SLOTS-1:0][SB_REGIONS-1:0] sb_release;
  logic [SLOTS-1:0] sb_release_tails;
  logic sb_load_query_valid;
  logic [SLOT_W-1:0] sb_load_query_slot;
  logic [LoadW-1:0] sb_load_query_xfer;
  logic sb_load_ok;
  logic [SLOT_W-1:0] sb_load_ok_slot;
  logic [LoadW-1:0] sb_load_ok_xfer;
  logic sb_compute_query_valid;
  logic [SLOT_W-1:0] sb_compute_query_slot;
  logic sb_compute_ok;
  logic [SLOT_W-1:0] sb_compute_ok_slot;
  logic config_commit;
  logic [31:0] config_commit_bytes;
  logic config_discard;
  logic [31:0] config_discard_bytes;
  logic feeder_handover;
  logic phase_record_valid;
  logic phase_record_ready;
  hn_cmd_record_req_t phase_record;
  logic records_busy;

  hn_cmd_phase #(
      .MESH_DIM(MESH_DIM)
  ) u_phase (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clear                   (fault_clear),
      .fault_active            (fault_active),
      .restart_slot            (alloc_slot),
      .job_valid               (job_valid),
      .abort                   (regs_cmd_abort),
      .job_retire              (job_retire),
      .alloc_valid             (alloc_valid),
      .alloc_slot              (alloc_slot),
      .alloc_seq               (alloc_seq),
      .alloc_ring_index        (alloc_ring_index),
      .alloc_last              (alloc_last),
      .head_arrived            (head_arrived),
      .head_flags              (head_flags),
      .head_weight_address     (head_weight_address),
      .head_weight_bytes       (head_weight_bytes),
      .head_weight_ok          (head_weight_ok),
      .slot_free               (slot_free),
      .slot_fetching           (slot_fetching),
      .slot_blocked            (slot_blocked),
      .head_slot               (head_slot),
      .slot_handoff            (slot_handoff),
      .tail_used               (tail_used),
      .tail_head               (tail_head),
      .slot_retire             (slot_retire),
      .busy                    (phase_busy),
      .verdict_valid           (verdict_valid),
      .verdict_slot            (verdict_slot),
      .verdict_legal           (verdict_legal),
      .verdict_field           (verdict_field),
      .verdict_summary         (verdict_summary),
      .dma_cmd_read_done_valid (dma_cmd_read_done_valid),
      .dma_cmd_read_done       (dma_cmd_read_done),
      .dma_cmd_write_done_valid(dma_cmd_write_done_valid),
      .dma_cmd_write_done      (dma_cmd_write_done),
      .dma_cmd_sem_valid       (dma_cmd_sem_valid),
      .dma_cmd_sem_value       (dma_cmd_sem_value),
      .weights_request         (weights_request),
      .weights_grant           (weights_grant),
      .weights_seq             (weights_seq),
      .weights_address         (weights_address),
      .weights_bytes           (weights_bytes),
      .sem_read_request        (sem_read_request),
      .sem_read_grant          (sem_read_grant),
      .sem_read_seq            (sem_read_seq),
      .sem_read_address        (sem_read_address),
      .load_request            (load_request),
      .load_grant              (load_grant),
      .load_seq                (load_seq),
      .load_slot               (load_slot),
      .load_xfer               (load_xfer),
      .store_request           (store_request),
      .store_grant             (store_grant),
      .store_seq               (store_seq),
      .store_slot              (store_slot),
      .signal_request          (signal_request),
      .signal_grant            (signal_grant),
      .signal_seq              (signal_seq),
      .signal_address          (signal_address),
      .signal_value            (signal_value),
      .sb_insert_valid         (sb_insert_valid),
      .sb_insert_slot          (sb_insert_slot),
      .sb_release              (sb_release),
      .sb_release_tails        (sb_release_tails),
      .sb_load_query_valid     (sb_load_query_valid),
      .sb_load_query_slot      (sb_load_query_slot),
      .sb_load_query_xfer      (sb_load_query_xfer),
      .sb_load_ok              (sb_load_ok),
      .sb_load_ok_slot         (sb_load_ok_slot),
      .sb_load_ok_xfer         (sb_load_ok_xfer),
      .sb_compute_query_valid  (sb_compute_query_valid),
      .sb_compute_query_slot   (sb_compute_query_slot),
      .sb_compute_ok           (sb_compute_ok),
      .sb_compute_ok_slot      (sb_compute_ok_slot),
      .config_commit           (config_commit),
      .config_commit_bytes     (config_commit_bytes),
      .config_discard          (config_discard),
      .config_discard_bytes    (config_discard_bytes),
      .feeder_handover         (feeder_handover),
      .feeder_cmd_done         (feeder_cmd_done),
      .post_cmd_done           (post_cmd_done),
      .psum_cmd_done           (psum_cmd_done),
      .ecc_fault_set           (ecc_fault_set),
      .ecc_fault               (ecc_fault),
      .ecc_tail_fault_set      (ecc_tail_fault_set),
      .ecc_tail_fault          (ecc_tail_fault),
      .record_valid            (phase_record_valid),
      .record_ready            (phase_record_ready),
      .record                  (phase_record),
      .fault_ready             (fault_ready),
      .fault_record            (fault_record),
      .records_pending         (records_busy),
      .cluster_hold            (phase_cluster_hold),
      .layer_active            (cmd_regs_layer_active)
  );

  // Hazard scoreboard
  logic sb_busy;
  logic [GB_BANKS-1:0] sb_bank_hold;

  hn_cmd_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (fault_clear),
      .head_slot          (head_slot),
      .insert_valid       (sb_insert_valid),
      .insert_slot        (sb_insert_slot),
      .insert_regions     (verdict_summary.regions),
      .insert_used        (verdict_used),
      .insert_ranges      (verdict_summary.ranges),
      .release_regions    (sb_release),
      .handoff            (slot_handoff),
      .release_tails      (sb_release_tails),
      .load_query_valid   (sb_load_query_valid),
      .load_query_slot    (sb_load_query_slot),
      .load_query_xfer    (sb_load_query_xfer),
      .load_ok            (sb_load_ok),
      .load_ok_slot       (sb_load_ok_slot),
      .load_ok_xfer       (sb_load_ok_xfer),
      .compute_query_valid(sb_compute_query_valid),
      .compute_query_slot (sb_compute_query_slot),
      .compute_ok         (sb_compute_ok),
      .compute_ok_slot    (sb_compute_ok_slot),
      .bank_hold          (sb_bank_hold),
      .busy               (sb_busy)
  );

  // Early wake of the descriptor in decode, while no older descriptor is in flight
  logic [MESH_DIM*MESH_DIM-1:0] wake_cluster_hold;
  logic [GB_BANKS-1:0] wake_bank_hold;

  hn_cmd_wake #(
      .MESH_DIM(MESH_DIM)
  ) u_wake (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (fault_clear),
      .fault_active  (fault_active),
      .oldest        (verdict_slot == head_slot),
      .early_clusters(early_clusters),
      .early_regions (early_regions),
      .cluster_enable(verdict_summary.cluster_enable),
      .regions       (verdict_summary.regions),
      .cluster_hold  (wake_cluster_hold),
      .bank_hold     (wake_bank_hold)
  );

  assign cmd_power_cluster_hold = phase_cluster_hold | wake_cluster_hold;
  assign cmd_power_bank_hold = sb_bank_hold | wake_bank_hold;

  // Unit configurations
  hn_cmd_take_t [ECC_SOURCES-1:0] layer_take;

  hn_cmd_config #(
      .MESH_DIM(MESH_DIM)
  ) u_config (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (cmd_flush || fault_clear),
      .capture_valid            (capture_valid),
      .capture_beat             (capture_beat),
      .capture_data             (capture_data),
      .commit                   (config_commit),
      .commit_slot              (verdict_slot),
      .commit_weight_bytes      (config_commit_bytes),
      .discard                  (config_discard),
      .discard_weight_bytes     (config_discard_bytes),
      .feeder_handover          (feeder_handover),
      .config_free              (config_free),
      .layer                    (config_layer),
      .mapping                  (config_mapping),
      .placements               (config_placements),
      .cmd_cluster_cfg_valid    (cmd_cluster_cfg_valid),
      .cluster_cmd_cfg_ready    (cluster_cmd_cfg_ready),
      .cmd_cluster_cfg          (cmd_cluster_cfg),
      .cmd_act_mesh_cfg_valid   (cmd_act_mesh_cfg_valid),
      .act_mesh_cmd_cfg_ready   (act_mesh_cmd_cfg_ready),
      .cmd_act_mesh_cfg         (cmd_act_mesh_cfg),
      .cmd_weight_mesh_cfg_valid(cmd_weight_mesh_cfg_valid),
      .weight_mesh_cmd_cfg_ready(weight_mesh_cmd_cfg_ready),
      .cmd_weight_mesh_cfg      (cmd_weight_mesh_cfg),
      .cmd_feeder_cfg_valid     (cmd_feeder_cfg_valid),
      .feeder_cmd_cfg_ready     (feeder_cmd_cfg_ready),
      .cmd_feeder_cfg           (cmd_feeder_cfg),
      .cmd_wpath_cfg_valid      (cmd_wpath_cfg_valid),
      .wpath_cmd_cfg_ready      (wpath_cmd_cfg_ready),
      .cmd_wpath_cfg            (cmd_wpath_cfg),
      .cmd_post_cfg_valid       (cmd_post_cfg_valid),
      .post_cmd_cfg_ready       (post_cmd_cfg_ready),
      .cmd_post_cfg             (cmd_post_cfg),
      .cmd_psum_cfg_valid       (cmd_psum_cfg_valid),
      .psum_cmd_cfg_ready       (psum_cmd_cfg_ready),
      .cmd_psum_cfg             (cmd_psum_cfg),
      .feeder_layer_take        (layer_take[ECC_FEEDER]),
      .psum_layer_take          (layer_take[ECC_PSUM]),
      .post_layer_take          (layer_take[ECC_POST])
  );

  // Owners of buffer errors
  logic [ECC_SOURCES-1:0] ecc_report_valid;
  hn_gb_ecc_fault_t [ECC_SOURCES-1:0] ecc_report;

  always_comb begin
    ecc_report_valid = '0;
    ecc_report_valid[ECC_FEEDER] = feeder_cmd_ecc_valid;
    ecc_report_valid[ECC_PSUM] = psum_cmd_ecc_valid;
    ecc_report_valid[ECC_POST] = post_cmd_ecc_valid;
    ecc_report = '0;
    ecc_report[ECC_FEEDER] = feeder_cmd_ecc;
    ecc_report[ECC_PSUM] = psum_cmd_ecc;
    ecc_report[ECC_POST] = post_cmd_ecc;
  end

  hn_cmd_ecc u_ecc (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (fault_clear),
      .fault_active  (fault_active),
      .slot_used     (~slot_free),
      .head_slot     (head_slot),
      .handoff       (slot_handoff),
      .tail_used     (tail_used),
      .tail_head     (tail_head),
      .retire        (slot_retire),
      .layer_take    (layer_take),
      .report_valid  (ecc_report_valid),
      .report        (ecc_report),
      .fault_set     (ecc_fault_set),
      .fault         (ecc_fault),
      .tail_fault_set(ecc_tail_fault_set),
      .tail_fault    (ecc_tail_fault)
  );

  // Records
  logic records_request_valid;
  logic records_request_ready;
  hn_cmd_record_req_t records_request;
  logic record_write_request;
  logic record_write_grant;
  hn_seq_t record_write_seq;
  logic [AXI_ADDR_W-1:0] record_write_address;
  hn_record_t record_write_payload;
  logic record_done_valid;
  logic [RING_INDEX_W-1:0] cq_tail;
  logic record_error;
  logic event_completion;
  logic event_fault;
  logic event_record_error;

  assign records_request_valid = fault_record_valid || phase_record_valid;
  assign records_request = fault_record_valid ? fault_record_out : phase_record;
  assign phase_record_ready = records_request_ready && !fault_record_valid;
  assign record_done_valid = dma_cmd_write_done_valid &&
      ((dma_cmd_write_done.seq.desc[PURPOSE_W-1:0] == WRITE_COMPLETION) ||
       (dma_cmd_write_done.seq.desc[PURPOSE_W-1:0] == WRITE_FAULT));

  // Hold record writes during the fault sequence, except in its record step. Held completion records
  // can then drain once software frees entries, to make room for the fault record.
  hn_cmd_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .request_valid     (records_request_valid),
      .request_ready     (records_request_ready),
      .request           (records_request),
      .cq_base           (regs_cmd_ring_cfg.cq_base),
      .cq_size           (regs_cmd_ring_cfg.cq_size),
      .cq_head           (regs_cmd_ring_cfg.cq_head),
      .clear_record_error(regs_cmd_clear_record_error),
      .hold              (fault_active && !fault_record_valid),
      .write_request     (record_write_request),
      .write_grant       (record_write_grant),
      .write_seq         (record_write_seq),
      .write_address     (record_write_address),
      .write_payload     (record_write_payload),
      .write_done_valid  (record_done_valid),
      .write_done_error  (dma_cmd_write_done.error),
      .cq_tail           (cq_tail),
      .record_error      (record_error),
      .event_completion  (event_completion),
      .event_fault       (event_fault),
      .event_record_error(event_record_error),
      .writing           (records_writing),
      .busy              (records_busy)
  );

  // DMA command issue
  hn_cmd_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (fault_clear),
      .fetch_request      (fetch_request),
      .fetch_grant        (fetch_grant),
      .fetch_seq          (fetch_seq),
      .fetch_address      (fetch_address),
      .weights_request    (weights_request),
      .weights_grant      (weights_grant),
      .weights_seq        (weights_seq),
      .weights_address    (weights_address),
      .weights_bytes      (weights_bytes),
      .sem_read_request   (sem_read_request),
      .sem_read_grant     (sem_read_grant),
      .sem_read_seq       (sem_read_seq),
      .sem_read_address   (sem_read_address),
      .load_request       (load_request),
      .load_grant         (load_grant),
      .load_seq           (load_seq),
      .load_slot          (load_slot),
      .load_xfer          (load_xfer),
      .store_request      (store_request),
      .store_grant        (store_grant),
      .store_seq          (store_seq),
      .store_slot         (store_slot),
      .signal_request     (signal_request),
      .signal_grant       (signal_grant),
      .signal_seq         (signal_seq),
      .signal_address     (signal_address),
      .signal_value       (signal_value),
      .record_request     (record_write_request),
      .record_grant       (record_write_grant),
      .record_seq         (record_write_seq),
      .record_address     (record_write_address),
      .record_payload     (record_write_payload),
      .ram_read_valid     (issue_ram_valid),
      .ram_read_addr      (issue_ram_addr),
      .ram_read_parity    (issue_ram_parity),
      .ram_data_valid     (ram_data_valid),
      .ram_data_for_issue (ram_data_for_issue),
      .ram_data           (ram_data),
      .cmd_dma_read_valid (cmd_dma_read_valid),
      .dma_cmd_read_ready (dma_cmd_read_ready),
      .cmd_dma_read_cmd   (cmd_dma_read_cmd),
      .cmd_dma_write_valid(cmd_dma_write_valid),
      .dma_cmd_write_ready(dma_cmd_write_ready),
      .cmd_dma_write_cmd  (cmd_dma_write_cmd),
      .busy               (issue_busy)
  );

  // Fault sequence
  hn_cmd_fault u_fault (
      .clk            (clk),
      .rst_n          (rst_n),
      .fault_ready    (fault_ready),
      .fault_record   (fault_record),
      .issue_busy     (issue_busy),
      .records_writing(records_writing),
      .dma_cmd_idle   (dma_cmd_idle),
      .active         (fault_active),
      .sources_stop   (cmd_sources_stop),
      .flush          (cmd_flush),
      .flush_next     (cmd_flush_next),
      .cancel_valid   (cmd_dma_cancel_valid),
      .cancel_seq     (cmd_dma_cancel_seq),
      .clear          (fault_clear),
      .record_valid   (fault_record_valid),
      .record_ready   (records_request_ready),
      .record         (fault_record_out),
      .job_skip       (fault_job_skip)
  );

  // Status and interrupt causes
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !job_valid && !phase_busy && !records_busy && !fault_active && !decode_busy &&
          !issue_busy;
    end
  end

  always_comb begin
    cmd_regs_status = '0;
    cmd_regs_status.idle = idle_q;
    cmd_regs_status.overflow_error = overflow_error;
    cmd_regs_status.record_error = record_error;
    cmd_regs_status.jobs_queued = jobs_queued;
    cmd_regs_status.ring_head = ring_head;
    cmd_regs_status.ring_tail = ring_tail;
    cmd_regs_status.cq_tail = cq_tail;
    cmd_regs_irq_event = '0;
    cmd_regs_irq_event[IRQ_COMPLETION_BIT] = event_completion;
    cmd_regs_irq_event[IRQ_FAULT_BIT] = event_fault;
    cmd_regs_irq_event[IRQ_OVERFLOW_BIT] = overflow_event;
    cmd_regs_irq_event[IRQ_RECORD_ERROR_BIT] = event_record_error;
  end

  // The weight path reports its layer end, which no phase waits for
  logic unused_signals;
  assign unused_signals = ^{wpath_cmd_done, sb_busy, issue_ram_grant};

endmodule
