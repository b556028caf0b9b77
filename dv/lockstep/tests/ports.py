# Top-level port names of uk_lockstep as the testbench drives and samples them.
PORTS = {
    "in_tvalid": "replica_ls_tvalid_i",
    "in_tready": "ls_replica_tready_o",
    "in_tdata": "replica_ls_tdata_i",
    "in_tlast": "replica_ls_tlast_i",
    "in_tdest": "replica_ls_tdest_i",
    "in_tuser": "replica_ls_tuser_i",
    "request": "ls_replica_request_o",
    "command": "ls_replica_command_o",
    "epoch": "ls_replica_epoch_o",
    "source": "ls_replica_source_o",
    "ack": "replica_ls_acknowledge_i",
    "out_tvalid": "ls_sink_tvalid_o",
    "out_tready": "sink_ls_tready_i",
    "out_tdata": "ls_sink_tdata_o",
    "out_tlast": "ls_sink_tlast_o",
    "out_tdest": "ls_sink_tdest_o",
    "out_tuser": "ls_sink_tuser_o",
    "command_width": 1,
    "epoch_width": 16,
    "apb": {
        "psel": "apb_psel_i",
        "pwrite": "apb_pwrite_i",
        "paddr": "apb_paddr_i",
        "pwdata": "apb_pwdata_i",
        "pready": "apb_pready_o",
        "prdata": "apb_prdata_o",
    },
    "apb_optional": {
        "penable": "apb_penable_i",
        "pstrb": "apb_pstrb_i",
        "pprot": "apb_pprot_i",
        "pslverr": "apb_pslverr_o",
    },
}

COMMAND_CODES = {"rollback": 0, "resync": 1}
