// Register map of the APB4 register block.
package uk_csr_pkg;

  localparam logic [uk_pkg::DataWidth-1:0] IdValue = 32'h554B_4D31;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // INDEXED REGISTERS
  localparam int unsigned PortIndexWidth = $clog2(uk_pkg::NumPorts);
  localparam int unsigned LabelIndexWidth = $clog2(uk_pkg::NumLabels);
  localparam int unsigned IndexWidth =
      (PortIndexWidth > LabelIndexWidth) ? PortIndexWidth : LabelIndexWidth;

  // ADDRESSES
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrParam = 12'h004;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrVersion = 12'h008;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrWatchdogLimit = 12'h010;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrRetransTimeout = 12'h014;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrRetryLimit = 12'h018;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrFaultThreshold = 12'h01C;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrLeakPeriod = 12'h020;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrCfgCommit = 12'h024;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrPartCmd = 12'h030;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrPartStatus = 12'h034;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrPartTimeout = 12'h038;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrFaultCommit = 12'h040;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStagemForce = 12'h044;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStagemBoxFault = 12'h048;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStage0BoxFault = 12'h04C;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStagemEnable = 12'h050;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStage0Bypass = 12'h054;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStagemActive = 12'h058;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStage0Active = 12'h05C;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrCriterionFail = 12'h060;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrFaultStatus = 12'h064;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrOverflowEvent = 12'h06C;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrIrqStatus = 12'h070;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrIrqEnable = 12'h074;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrFirewallEvent = 12'h078;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrSwLabel = 12'h080;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrLabel = 12'h0A0;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrLinkEventPortsLow = 12'h0D0;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrLinkEventPortsHigh = 12'h0D4;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrPortFaultLow = 12'h0D8;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrPortFaultHigh = 12'h0DC;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrWatchdogLimitActive = 12'h0E0;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrRetransTimeoutActive = 12'h0E4;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrRetryLimitActive = 12'h0E8;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrFaultThresholdActive = 12'h0EC;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrLeakPeriodActive = 12'h0F0;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrPartMask = 12'h100;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrPartMaskActive = 12'h200;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrStatusCount = 12'h300;
  localparam logic [uk_pkg::ApbAddrWidth-1:0] AddrLinkEvent = 12'h500;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_PARAM,
    REG_VERSION,
    REG_WATCHDOG_LIMIT,
    REG_RETRANS_TIMEOUT,
    REG_RETRY_LIMIT,
    REG_FAULT_THRESHOLD,
    REG_LEAK_PERIOD,
    REG_CFG_COMMIT,
    REG_PART_CMD,
    REG_PART_STATUS,
    REG_PART_TIMEOUT,
    REG_FAULT_COMMIT,
    REG_STAGEM_FORCE,
    REG_STAGEM_BOX_FAULT,
    REG_STAGE0_BOX_FAULT,
    REG_STAGEM_ENABLE,
    REG_STAGE0_BYPASS,
    REG_STAGEM_ACTIVE,
    REG_STAGE0_ACTIVE,
    REG_CRITERION_FAIL,
    REG_FAULT_STATUS,
    REG_OVERFLOW_EVENT,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FIREWALL_EVENT,
    REG_SW_LABEL,
    REG_LABEL,
    REG_LINK_EVENT_PORTS_LOW,
    REG_LINK_EVENT_PORTS_HIGH,
    REG_PORT_FAULT_LOW,
    REG_PORT_FAULT_HIGH,
    REG_WATCHDOG_LIMIT_ACTIVE,
    REG_RETRANS_TIMEOUT_ACTIVE,
    REG_RETRY_LIMIT_ACTIVE,
    REG_FAULT_THRESHOLD_ACTIVE,
    REG_LEAK_PERIOD_ACTIVE,
    REG_PART_MASK,
    REG_PART_MASK_ACTIVE,
    REG_STATUS_COUNT,
    REG_LINK_EVENT
  } uk_csr_reg_e;

endpackage
