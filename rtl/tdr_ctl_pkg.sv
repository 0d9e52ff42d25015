// Control-plane types shared by tdr_csr, tdr_ctl and tdr_mon
package tdr_ctl_pkg;

  import tdr_pkg::*;

  // Frame tracker countdown, signed symbols from lane 0 of the current beat
  localparam int TRACK_W = 27;

  // Slips kept for late framer reports
  localparam int SLIP_HISTORY = 8;

  // Clocks from a framer report to its compare with the prediction
  localparam int REPORT_STAGES = 4;

  // Arm state: idle, waiting for the armed frame, token between ctl and the output
  typedef enum logic [1:0] {
    ARM_IDLE    = 2'd0,
    ARM_PENDING = 2'd1,
    ARM_FLIGHT  = 2'd2
  } arm_e;

  // Commands from the register block to ctl, single-clock pulses, at most one
  typedef struct packed {
    logic arm;
    logic [FRAME_NUM_W-1:0] arm_frame;
    logic disarm;
    logic load_now;
    logic soft_restart;
  } ctl_cmd_t;

  typedef struct packed {
    // Levels
    acq_e acq;
    logic link_up;
    logic los;
    logic track_lost;
    logic arm_pending;
    logic in_flight;
    logic pol_swap;
    logic [FRAME_NUM_W-1:0] pend_frame;
    logic [FRAME_NUM_W-1:0] next_frame;
    logic [COUNT_W-1:0] commit_index;
    lane_t commit_lane;
    // Single-clock events
    logic arm_accepted;
    logic arm_refused;
    logic arm_late;
    logic arm_cancelled;
    logic committed;
    logic commit_done;
    logic load_done;
    logic report;
    logic report_mismatch;
    logic assign_flip;
    logic overrun;
  } ctl_status_t;

  // Capture: symbols, stored bits per component and the clipping shift
  localparam int CAPTURE_SYMBOLS = 4096;
  localparam int CAPTURE_PART_W = 8;
  localparam int CAPTURE_WORD_W = 4 * CAPTURE_PART_W;
  localparam int CAPTURE_SHIFT_W = 3;

  // Register-block access to the monitors, answered in the next clock.
  // restart is csr's soft restart command, in the clock it goes to ctl.
  typedef struct packed {
    logic restart;
    logic read;
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
  } mon_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
  } mon_rsp_t;

endpackage
