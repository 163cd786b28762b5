// =============================================================================
// mhj_mem_port_pkg.sv : memory port credit defaults and tag liveness
// =============================================================================

package mhj_mem_port_pkg;

  // ===========================================================================
  // Credit defaults
  // ===========================================================================

  localparam int CREDIT_W = 8;

  localparam int RD_CREDIT_HOST = 2;
  localparam int RD_CREDIT_SCHED = 2;
  localparam int RD_CREDIT_COL_LARGE = 48;
  localparam int RD_CREDIT_COL_SMALL = 24;
  localparam int WR_CREDIT_HOST = 4;
  localparam int WR_CREDIT_RES_LARGE = 24;
  localparam int WR_CREDIT_RES_SMALL = 12;
  localparam int CREDIT_OTHER = 4;

  function automatic int rd_credit(mhj_pkg::build_e build, int client);
    case (client)
      mhj_pkg::RD_HOST: return RD_CREDIT_HOST;
      mhj_pkg::RD_SCHED: return RD_CREDIT_SCHED;
      mhj_pkg::RD_COL:
      return (build == mhj_pkg::BUILD_SMALL) ? RD_CREDIT_COL_SMALL : RD_CREDIT_COL_LARGE;
      default: return CREDIT_OTHER;
    endcase
  endfunction

  function automatic int wr_credit(mhj_pkg::build_e build, int client);
    case (client)
      mhj_pkg::WR_HOST: return WR_CREDIT_HOST;
      mhj_pkg::WR_RESULT:
      return (build == mhj_pkg::BUILD_SMALL) ? WR_CREDIT_RES_SMALL : WR_CREDIT_RES_LARGE;
      default: return CREDIT_OTHER;
    endcase
  endfunction

  // ===========================================================================
  // Tag liveness
  // ===========================================================================

  // The package's beat_live looks at the active epoch only. Shadow fetches run
  // under the shadow epoch, so their responses must count as live as well.
  function automatic logic tag_live(mhj_pkg::slot_state_t state, mhj_pkg::epoch_t epoch);
    logic killed;
    logic active;
    logic shadow;
    killed = state.kill && state.kill_epoch == epoch;
    active = state.active && state.epoch == epoch;
    shadow = state.shadow && state.shadow_epoch == epoch;
    return !killed && (active || shadow);
  endfunction

endpackage
