// Policy unit types

package ldn_policy_pkg;
  import ldn_pkg::*;

  // Anchor and sweeper tables hold two policies per row
  localparam int unsigned POLICIES_PER_ROW = 2;
  localparam int unsigned ANCHOR_ROWS = NUM_POLICIES / POLICIES_PER_ROW;
  localparam int unsigned ANCHOR_ROW_W = POLICY_IDX_W - 1;
  localparam int unsigned ANCHOR_COPIES = 2;

  // Time gate pass restarts a policy this many windows past the window of now
  localparam int unsigned RESTART_WINDOWS = 4;
  localparam logic [EPOCH_W-1:0] RESTART_LABEL_STEP = EPOCH_W'(3);

  // Reset policy with W of 1 ms, so p = 19, s = 22 and R = floor((2^51 - 1) / 10^6)
  localparam logic [WINDOW_W-1:0] INIT_WINDOW = WINDOW_W'(64'd1_000_000);
  localparam logic [RECIP_W-1:0] INIT_RECIP = RECIP_W'(64'd2_251_799_813);
  localparam logic [NORM_SHIFT_W-1:0] INIT_NORM_SHIFT = NORM_SHIFT_W'(22);

  // Register offsets within the policy window
  localparam int unsigned REG_OFFSET_W = 12;
  localparam logic [REG_OFFSET_W-1:0] REG_LIMIT = REG_OFFSET_W'('h000);
  localparam logic [REG_OFFSET_W-1:0] REG_SOFT = REG_OFFSET_W'('h004);
  localparam logic [REG_OFFSET_W-1:0] REG_WINDOW_LO = REG_OFFSET_W'('h008);
  localparam logic [REG_OFFSET_W-1:0] REG_WINDOW_HI = REG_OFFSET_W'('h00C);
  localparam logic [REG_OFFSET_W-1:0] REG_FLAGS = REG_OFFSET_W'('h010);
  localparam logic [REG_OFFSET_W-1:0] REG_CMD = REG_OFFSET_W'('h014);
  localparam logic [REG_OFFSET_W-1:0] REG_RECIP = REG_OFFSET_W'('h018);
  localparam logic [REG_OFFSET_W-1:0] REG_LABEL = REG_OFFSET_W'('h01C);
  localparam logic [REG_OFFSET_W-1:0] REG_START_LO = REG_OFFSET_W'('h020);
  localparam logic [REG_OFFSET_W-1:0] REG_START_HI = REG_OFFSET_W'('h024);
  localparam logic [REG_OFFSET_W-1:0] REG_BURST = REG_OFFSET_W'('h028);

  // Command and flag fields
  localparam int unsigned CMD_READ_BIT = 31;
  localparam int unsigned FLAG_DENIED_BIT = 4;
  localparam int unsigned FLAG_TYPE_LSB = 8;
  localparam int unsigned PTYPE_W = $bits(ptype_e);

  typedef anchor_t [POLICIES_PER_ROW-1:0] anchor_row_t;

  typedef struct packed {
    logic [WINDOW_W-1:0] window;
    anchor_t             anchor;
  } sweep_entry_t;

  typedef sweep_entry_t [POLICIES_PER_ROW-1:0] sweep_row_t;

  // Fields whose change restarts a bucket policy, kept apart for the write's compare
  typedef struct packed {
    ptype_e             ptype;
    logic [COUNT_W-1:0] burst;
    logic [COUNT_W-1:0] limit;
  } restart_fields_t;

  localparam sweep_entry_t INIT_SWEEP_ENTRY = '{window: INIT_WINDOW, anchor: '0};

  localparam policy_t INIT_POLICY = '{
      drain_rate: '0,
      rate_shift: '0,
      rate: '0,
      norm_shift: INIT_NORM_SHIFT,
      recip: INIT_RECIP,
      cfg: '{
          ptype: PTYPE_SLIDING,
          burst: '0,
          count_denied: 1'b0,
          action: ACTION_ALLOW,
          soft_mark: '0,
          limit: '0,
          window: INIT_WINDOW
      }
  };

endpackage
