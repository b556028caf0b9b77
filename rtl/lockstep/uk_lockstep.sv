// Lockstep comparison and rollback controller for three replicas of one partition.
module uk_lockstep
  import uk_ls_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REPLICA INGRESS
    input  logic [NumReplicas-1:0]                replica_ls_tvalid_i,
    output logic [NumReplicas-1:0]                ls_replica_tready_o,
    input  logic [NumReplicas-1:0][DataWidth-1:0] replica_ls_tdata_i,
    input  logic [NumReplicas-1:0]                replica_ls_tlast_i,
    input  logic [NumReplicas-1:0][DestWidth-1:0] replica_ls_tdest_i,
    input  logic [NumReplicas-1:0][UserWidth-1:0] replica_ls_tuser_i,

    // REPLICA CONTROL
    output logic [NumReplicas-1:0] ls_replica_request_o,
    output logic [NumReplicas-1:0] ls_replica_command_o,  // 0 rollback, 1 resync
    output logic [NumReplicas-1:0][EpochWidth-1:0] ls_replica_epoch_o,
    output logic [NumReplicas-1:0][ReplicaWidth-1:0] ls_replica_source_o,
    input logic [NumReplicas-1:0] replica_ls_acknowledge_i,

    // EGRESS
    output logic                 ls_sink_tvalid_o,
    input  logic                 sink_ls_tready_i,
    output logic [DataWidth-1:0] ls_sink_tdata_o,
    output logic                 ls_sink_tlast_o,
    output logic [DestWidth-1:0] ls_sink_tdest_o,
    output logic [UserWidth-1:0] ls_sink_tuser_o,   // bit 6 error on the last beat

    // APB4
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [   DataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [   DataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  // RESET
  logic rst_sync_n;
  logic ports_open_q;  // ports accept transfers from the second cycle after reset release

  uk_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  // UNIT SIGNALS
  uk_ls_cfg_t                                  csr_all_cfg;
  uk_ls_command_t                              csr_recovery_command;
  uk_ls_ingress_mode_e    [   NumReplicas-1:0] recovery_ingress_mode;
  uk_ls_head_t            [   NumReplicas-1:0] ingress_vote_head;
  logic                   [   NumReplicas-1:0] vote_ingress_pop;
  logic                   [   NumReplicas-1:0] vote_ingress_seek;
  logic                                        epoch_vote_room;
  uk_ls_vote_beat_t                            vote_epoch_beat;
  uk_ls_vote_event_t                           vote_all_event;
  logic                   [   NumReplicas-1:0] vote_all_sync;
  uk_ls_vote_control_t                         recovery_vote_control;
  uk_ls_epoch_command_t                        recovery_epoch_command;
  uk_ls_epoch_event_t                          epoch_all_event;
  uk_ls_epoch_status_t                         epoch_csr_status;
  logic                   [BufferPtrWidth-1:0] epoch_egress_release;
  logic                   [BufferPtrWidth-1:0] egress_epoch_sent;
  uk_ls_ram_request_t                          epoch_ram_request;
  logic                   [      RamWidth-1:0] ram_epoch_data;
  uk_ls_ram_read_t                             egress_ram_request;
  logic                   [      RamWidth-1:0] ram_egress_data;
  uk_ls_memory_event_t                         egress_csr_memory;
  uk_ls_recovery_status_t                      recovery_csr_status;
  uk_ls_recovery_event_t                       recovery_csr_event;

  // INGRESS
  for (genvar replica = 0; replica < NumReplicas; replica++) begin : g_ingress
    uk_ls_ingress u_ingress (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_sync_n),
        .accept_enable_i        (ports_open_q),
        .replica_ls_tvalid_i    (replica_ls_tvalid_i[replica]),
        .ls_replica_tready_o    (ls_replica_tready_o[replica]),
        .replica_ls_tdata_i     (replica_ls_tdata_i[replica]),
        .replica_ls_tlast_i     (replica_ls_tlast_i[replica]),
        .replica_ls_tdest_i     (replica_ls_tdest_i[replica]),
        .replica_ls_tuser_i     (replica_ls_tuser_i[replica]),
        .recovery_ingress_mode_i(recovery_ingress_mode[replica]),
        .vote_ingress_pop_i     (vote_ingress_pop[replica]),
        .vote_ingress_seek_i    (vote_ingress_seek[replica]),
        .ingress_vote_head_o    (ingress_vote_head[replica])
    );
  end

  // VOTE
  uk_ls_vote u_vote (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .csr_all_cfg_i           (csr_all_cfg),
      .ingress_vote_head_i     (ingress_vote_head),
      .vote_ingress_pop_o      (vote_ingress_pop),
      .vote_ingress_seek_o     (vote_ingress_seek),
      .epoch_vote_room_i       (epoch_vote_room),
      .recovery_vote_control_i (recovery_vote_control),
      .recovery_epoch_command_i(recovery_epoch_command),
      .vote_epoch_beat_o       (vote_epoch_beat),
      .vote_all_event_o        (vote_all_event),
      .vote_all_sync_o         (vote_all_sync)
  );

  // EPOCH BUFFER
  uk_ls_epoch u_epoch (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .vote_epoch_beat_i       (vote_epoch_beat),
      .recovery_epoch_command_i(recovery_epoch_command),
      .egress_epoch_sent_i     (egress_epoch_sent),
      .epoch_vote_room_o       (epoch_vote_room),
      .epoch_egress_release_o  (epoch_egress_release),
      .epoch_all_event_o       (epoch_all_event),
      .epoch_csr_status_o      (epoch_csr_status),
      .epoch_ram_request_o     (epoch_ram_request),
      .ram_epoch_data_i        (ram_epoch_data)
  );

  uk_ls_ram u_ram (
      .clk_i      (clk_i),
      .a_request_i(epoch_ram_request),
      .a_data_o   (ram_epoch_data),
      .b_request_i(egress_ram_request),
      .b_data_o   (ram_egress_data)
  );

  // EGRESS
  uk_ls_egress u_egress (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .epoch_egress_release_i(epoch_egress_release),
      .egress_epoch_sent_o   (egress_epoch_sent),
      .egress_ram_request_o  (egress_ram_request),
      .ram_egress_data_i     (ram_egress_data),
      .egress_csr_memory_o   (egress_csr_memory),
      .ls_sink_tvalid_o      (ls_sink_tvalid_o),
      .sink_ls_tready_i      (sink_ls_tready_i),
      .ls_sink_tdata_o       (ls_sink_tdata_o),
      .ls_sink_tlast_o       (ls_sink_tlast_o),
      .ls_sink_tdest_o       (ls_sink_tdest_o),
      .ls_sink_tuser_o       (ls_sink_tuser_o)
  );

  // RECOVERY
  uk_ls_recovery u_recovery (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .csr_all_cfg_i           (csr_all_cfg),
      .csr_recovery_command_i  (csr_recovery_command),
      .vote_all_event_i        (vote_all_event),
      .vote_all_sync_i         (vote_all_sync),
      .epoch_all_event_i       (epoch_all_event),
      .recovery_ingress_mode_o (recovery_ingress_mode),
      .recovery_vote_control_o (recovery_vote_control),
      .recovery_epoch_command_o(recovery_epoch_command),
      .recovery_csr_status_o   (recovery_csr_status),
      .recovery_csr_event_o    (recovery_csr_event),
      .ls_replica_request_o    (ls_replica_request_o),
      .ls_replica_command_o    (ls_replica_command_o),
      .ls_replica_epoch_o      (ls_replica_epoch_o),
      .ls_replica_source_o     (ls_replica_source_o),
      .replica_ls_acknowledge_i(replica_ls_acknowledge_i)
  );

  // REGISTERS
  uk_ls_csr u_csr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .accept_enable_i       (ports_open_q),
      .apb_psel_i            (apb_psel_i),
      .apb_penable_i         (apb_penable_i),
      .apb_pwrite_i          (apb_pwrite_i),
      .apb_paddr_i           (apb_paddr_i),
      .apb_pwdata_i          (apb_pwdata_i),
      .apb_pstrb_i           (apb_pstrb_i),
      .apb_pprot_i           (apb_pprot_i),
      .apb_pready_o          (apb_pready_o),
      .apb_prdata_o          (apb_prdata_o),
      .apb_pslverr_o         (apb_pslverr_o),
      .irq_o                 (irq_o),
      .csr_all_cfg_o         (csr_all_cfg),
      .csr_recovery_command_o(csr_recovery_command),
      .vote_all_event_i      (vote_all_event),
      .vote_all_sync_i       (vote_all_sync),
      .epoch_all_event_i     (epoch_all_event),
      .epoch_csr_status_i    (epoch_csr_status),
      .egress_csr_memory_i   (egress_csr_memory),
      .recovery_csr_status_i (recovery_csr_status),
      .recovery_csr_event_i  (recovery_csr_event)
  );

endmodule
