// =============================================================================
// mhj_mem_port_pkg.sv : memory port floors, caps and tag liveness
// =============================================================================

package mhj_mem_port_pkg;

  // ===========================================================================
  // Credit caps
  // ===========================================================================

  localparam int CREDIT_W = 8;

  // A descriptor read of one slot never waits for another slot's read.
  localparam int RD_CREDIT_HOST_SLOT = 1;
  // A shadow load reads its plan and up to two chunk tables, and every slot
  // may load at once, so the scheduler can hold three reads a slot.
  localparam int RD_CREDIT_SCHED_SLOT = 3;
  localparam int RD_CREDIT_COL_LARGE = 48;
  localparam int RD_CREDIT_COL_SMALL = 24;
  localparam int WR_CREDIT_HOST = 4;
  localparam int CREDIT_OTHER = 4;

  // The result writer's cap is its floor plus the shared part. One slot may
  // then hold 17 (8), which covers a sort's 12 writes in flight and 5 bursts of
  // output room.
  localparam int WR_CREDIT_RES_LARGE = 20;
  localparam int WR_CREDIT_RES_SMALL = 9;

  // Node reads run about 0.2 a cycle at the probe target and hold their ID
  // about 234 cycles at 200 cycles of memory latency, so near 47 are in flight.
  // Column reads of 1 KiB leave the other IDs enough for a 16-byte key.
  localparam int RD_CREDIT_CHAIN_LARGE = 52;
  localparam int RD_CREDIT_CHAIN_SMALL = 20;

  // 56 B a cycle of 256-byte leaf block reads is 0.22 reads a cycle. A read
  // holds its credit about 235 cycles at 200 cycles of memory latency, so
  // about 52 are in flight. The leaf feed leaves some credits idle, and the
  // root reaches 3.5 records a cycle from 54, its floor and the shared part.
  localparam int RD_CREDIT_MERGE_LARGE = 54;
  localparam int RD_CREDIT_MERGE_SMALL = 24;

  // The chain log leaves as 1 KiB bursts, about one per 30 cycles at four
  // inserts a cycle, so eight cover 200 cycles with margin. The log keeps one
  // of its writes for each other slot, so the cap is eight (four) plus those.
  localparam int WR_CREDIT_CHAIN_LARGE = 11;
  localparam int WR_CREDIT_CHAIN_SMALL = 5;

  // Match bytes are written only for nodes past the on-chip match bits, a
  // rare case, so they get a small share to leave the IDs to output writes.
  // The client keeps one of its writes for each other slot, so the cap is
  // four plus those.
  localparam int WR_CREDIT_MATCH_LARGE = 7;
  localparam int WR_CREDIT_MATCH_SMALL = 5;

  // Run writes match the merge output rate, about 12 bursts of 1 KiB in
  // flight at 56 B a cycle, with margin for shorter run-list writes.
  localparam int WR_CREDIT_RUN_LARGE = 16;
  localparam int WR_CREDIT_RUN_SMALL = 8;

  // Partition spill leaves as 256-byte bursts. The cap is the partitioner's
  // floor plus the shared part, about one burst per 11 cycles at 200 cycles of
  // latency, which is below the spill rate and sets the partitioning time.
  localparam int WR_CREDIT_PART_LARGE = 18;
  localparam int WR_CREDIT_PART_SMALL = 8;
  // Read-back keeps 16 reads of 1 KiB in flight, the whole reorder buffer, to
  // reach one beat a cycle at 200 cycles of latency.
  localparam int RD_CREDIT_PART_LARGE = 16;
  localparam int RD_CREDIT_PART_SMALL = 8;

  function automatic int rd_credit(mhj_pkg::build_e build, int client);
    logic small_build;
    small_build = (build == mhj_pkg::BUILD_SMALL);
    case (client)
      mhj_pkg::RD_HOST:  return RD_CREDIT_HOST_SLOT * mhj_pkg::num_slots(build);
      mhj_pkg::RD_SCHED: return RD_CREDIT_SCHED_SLOT * mhj_pkg::num_slots(build);
      mhj_pkg::RD_COL:   return small_build ? RD_CREDIT_COL_SMALL : RD_CREDIT_COL_LARGE;
      mhj_pkg::RD_CHAIN: return small_build ? RD_CREDIT_CHAIN_SMALL : RD_CREDIT_CHAIN_LARGE;
      mhj_pkg::RD_MERGE: return small_build ? RD_CREDIT_MERGE_SMALL : RD_CREDIT_MERGE_LARGE;
      mhj_pkg::RD_PART:  return small_build ? RD_CREDIT_PART_SMALL : RD_CREDIT_PART_LARGE;
      default:           return CREDIT_OTHER;
    endcase
  endfunction

  function automatic int wr_credit(mhj_pkg::build_e build, int client);
    logic small_build;
    small_build = (build == mhj_pkg::BUILD_SMALL);
    case (client)
      mhj_pkg::WR_HOST:   return WR_CREDIT_HOST;
      mhj_pkg::WR_RESULT: return small_build ? WR_CREDIT_RES_SMALL : WR_CREDIT_RES_LARGE;
      mhj_pkg::WR_CHAIN:  return small_build ? WR_CREDIT_CHAIN_SMALL : WR_CREDIT_CHAIN_LARGE;
      mhj_pkg::WR_MATCH:  return small_build ? WR_CREDIT_MATCH_SMALL : WR_CREDIT_MATCH_LARGE;
      mhj_pkg::WR_RUN:    return small_build ? WR_CREDIT_RUN_SMALL : WR_CREDIT_RUN_LARGE;
      mhj_pkg::WR_PART:   return small_build ? WR_CREDIT_PART_SMALL : WR_CREDIT_PART_LARGE;
      default:            return CREDIT_OTHER;
    endcase
  endfunction

  // ===========================================================================
  // Credit floors
  // ===========================================================================

  // Floors are reserved out of the IDs, and the rest is shared up to the caps.
  // The large build's read floors leave 53 shared IDs, so the merge tree can
  // reach 54 and the chain engine and column reader 60 between them.
  localparam int RD_FLOOR_COL_LARGE = 4;
  localparam int RD_FLOOR_COL_SMALL = 3;
  localparam int RD_FLOOR_CHAIN_LARGE = 3;
  localparam int RD_FLOOR_CHAIN_SMALL = 2;
  localparam int WR_FLOOR_PART_LARGE = 2;
  localparam int FLOOR_OTHER = 1;

  function automatic int rd_floor(mhj_pkg::build_e build, int client);
    logic small_build;
    small_build = (build == mhj_pkg::BUILD_SMALL);
    case (client)
      mhj_pkg::RD_COL:   return small_build ? RD_FLOOR_COL_SMALL : RD_FLOOR_COL_LARGE;
      mhj_pkg::RD_CHAIN: return small_build ? RD_FLOOR_CHAIN_SMALL : RD_FLOOR_CHAIN_LARGE;
      default:           return FLOOR_OTHER;
    endcase
  endfunction

  // The result writer, chain log and match bytes keep one write for each slot.
  // Their port floor is the sum of those, so a slot below its own floor never
  // waits for the shared part, whatever the other slots hold.
  function automatic int wr_floor(mhj_pkg::build_e build, int client);
    logic small_build;
    small_build = (build == mhj_pkg::BUILD_SMALL);
    case (client)
      mhj_pkg::WR_RESULT: return mhj_pkg::num_slots(build);
      mhj_pkg::WR_CHAIN:  return mhj_pkg::num_slots(build);
      mhj_pkg::WR_MATCH:  return mhj_pkg::num_slots(build);
      mhj_pkg::WR_PART:   return small_build ? FLOOR_OTHER : WR_FLOOR_PART_LARGE;
      default:            return FLOOR_OTHER;
    endcase
  endfunction

  // The result writer keeps a reserve of the write shared part, so a join
  // slot's request above its floor never waits on the scratch writers alone.
  localparam int WR_RESERVE_RES_LARGE = 2;
  localparam int WR_RESERVE_RES_SMALL = 1;

  function automatic int wr_reserve(mhj_pkg::build_e build, int client);
    logic small_build;
    small_build = (build == mhj_pkg::BUILD_SMALL);
    case (client)
      mhj_pkg::WR_RESULT: return small_build ? WR_RESERVE_RES_SMALL : WR_RESERVE_RES_LARGE;
      default:            return 0;
    endcase
  endfunction

  // ===========================================================================
  // Read sizes and reorder buffer
  // ===========================================================================

  localparam int RD_MAX_BYTES = 1024;
  localparam int BLOCK_BYTES = 128;
  localparam int RING_BEATS = 8;

  function automatic int rob_bytes(mhj_pkg::build_e build);
    return (build == mhj_pkg::BUILD_SMALL) ? 8192 : 16384;
  endfunction

  // Read clients of the control pool
  localparam int RD_CONTROL_CLIENTS = (1 << mhj_pkg::RD_HOST) | (1 << mhj_pkg::RD_SCHED);

  // Descriptor, plan and chunk table reads are 64 bytes, so the control pool
  // holds one block for every read the caps of its clients allow.
  function automatic int rd_control_blocks(mhj_pkg::build_e build);
    int blocks;
    blocks = 0;
    for (int client = 0; client < mhj_pkg::NUM_RD_CLIENTS; client++) begin
      if (RD_CONTROL_CLIENTS[client]) blocks += rd_credit(build, client);
    end
    return blocks;
  endfunction

  localparam int RD_MAX_BLOCKS = RD_MAX_BYTES / BLOCK_BYTES;
  localparam int BUDGET_W = $clog2(RD_MAX_BLOCKS + 1);

  // Reservations of other clients that a read short of blocks lets pass
  // before it takes the block turn
  localparam int BLOCK_PATIENCE = 4;

  // Blocks a read reserves. An over-long read is refused at the firewall, and
  // it reserves the most a read can take until then.
  function automatic int unsigned read_blocks(logic [mhj_pkg::MEM_LEN_W-1:0] len,
                                              int block_log2);
    int unsigned blocks;
    blocks = (32'(len) >> block_log2) + 1;
    return (blocks > unsigned'(RD_MAX_BLOCKS)) ? unsigned'(RD_MAX_BLOCKS) : blocks;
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
