// Control-plane types shared by tdr_csr, tdr_ctl and tdr_mon
package tdr_ctl_pkg;

  import tdr_pkg::*;

  // Commands from the register block to ctl, single-cycle pulses
  typedef struct packed {
    logic arm;
    logic [FRAME_NUM_W-1:0] arm_frame;
    logic disarm;
    logic load_now;
    logic soft_restart;
  } ctl_cmd_t;

  typedef struct packed {
    acq_e acq;
    logic link_up;
    logic arm_pending;
    logic token_in_flight;
    logic arm_refused;
    logic arm_late;
    logic arm_cancelled;
    logic committed;
    logic pol_swap;
    logic report_mismatch;
    logic assign_flip;
    logic [COUNT_W-1:0] commit_index;
  } ctl_status_t;

  // Register-block read port into the monitors
  typedef struct packed {
    logic read;
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } mon_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
  } mon_rsp_t;

endpackage
