// top_recovery_model: the DPI imports of the recovery controller model (dv/model/recovery_ctrl,
// recovery_dpi.cc) and a class that holds its handle: one controller per group slot, stepped
// once per cycle with what the test bench observed, returning what the rapid recovery unit does
// in that cycle (state, hold of the group and of an outvoted member alone, quiesce of a
// triple's majority, clear, restore beat, release) and the fault codes it logs.
import "DPI-C" function chandle dl_recovery_model_create(int group_slots);
import "DPI-C" function void dl_recovery_model_reset(chandle h);
import "DPI-C" function int dl_recovery_model_step(
  chandle h,
  int g,
  int mode,
  int flags,
  int outstanding
);
import "DPI-C" function int dl_recovery_model_events(
  chandle h,
  int g
);
import "DPI-C" function int dl_recovery_model_event(
  chandle h,
  int g,
  int i
);
import "DPI-C" function void dl_recovery_model_upset_words(
  chandle h,
  int g,
  int corrected,
  int uncorrectable
);
import "DPI-C" function void dl_recovery_model_split(
  chandle h,
  int g
);
import "DPI-C" function int dl_recovery_model_group_state(
  chandle h,
  int g,
  bit sw_irq
);
import "DPI-C" function int dl_recovery_model_group_cause(
  chandle h,
  int g
);
import "DPI-C" function int dl_recovery_model_corr_count(
  chandle h,
  int g
);
import "DPI-C" function int dl_recovery_model_uncorr_count(
  chandle h,
  int g
);
import "DPI-C" function int dl_recovery_model_status(
  chandle h,
  int g
);
import "DPI-C" function void dl_recovery_model_clear(
  chandle h,
  int g,
  bit corr,
  bit uncorr,
  bit done,
  bit status_uncorr
);

import "DPI-C" function bit dl_recovery_model_hold_now(
  chandle h,
  int g
);

import "DPI-C" function int dl_recovery_model_member_hold_now(
  chandle h,
  int g
);

class top_recovery_model;
  // inputs of one step (flags of dl_recovery_model_step)
  typedef struct {
    int unsigned mode;          // 0 independent, 1 dual, 2 triple
    bit          mismatch;
    bit          nomajority;
    bit          replay_fault;
    bit          replaying;
    bit          resync;
    bit          lock;
    bit          defer_triple;
    bit          sp_nonzero;
    bit          sp_zero;
    bit          asleep_idle;
    logic [2:0]  member_mismatch;  // bit m: member m differs from the vote (triple)
    int          outstanding;
  } in_t;

  // outputs of one step
  typedef struct {
    int unsigned state;
    bit          hold;
    logic [2:0]  member_hold;  // bit m: member m held alone (outvoted member of a triple)
    bit          quiesce;      // the triple's majority quiesced: no new access forwarded
    bit          clear;
    bit          released;
    bit          busy;
    bit          sw_irq;
    bit          sync_fail;
    int          restore_beat;  // -1: none
    int unsigned events[$];
  } out_t;

  chandle handle;

  function new(int unsigned group_slots);
    handle = dl_recovery_model_create(int'(group_slots));
  endfunction

  function void reset();
    dl_recovery_model_reset(handle);
  endfunction

  function void step(int unsigned g, in_t in, output out_t out);
    int flags;
    int r;
    flags = int'(in.mismatch) | (int'(in.nomajority) << 1) | (int'(in.replay_fault) << 2)
          | (int'(in.replaying) << 3) | (int'(in.resync) << 4) | (int'(in.lock) << 5)
          | (int'(in.defer_triple) << 6) | (int'(in.sp_nonzero) << 7) | (int'(in.sp_zero) << 8)
          | (int'(in.asleep_idle) << 9) | (int'(in.member_mismatch) << 10);
    r = dl_recovery_model_step(handle, int'(g), int'(in.mode), flags, in.outstanding);
    out.state = r & 7;
    out.hold = r[3];
    out.clear = r[4];
    out.released = r[5];
    out.busy = r[6];
    out.sw_irq = r[7];
    out.sync_fail = r[8];
    out.restore_beat = ((r >> 9) & 31) - 1;
    out.quiesce = r[14];
    out.member_hold = 3'(r >> 15);
    out.events.delete();
    for (int i = 0; i < dl_recovery_model_events(handle, int'(g)); i++) begin
      out.events.push_back(int'(dl_recovery_model_event(handle, int'(g), i)));
    end
    // functional coverage of the recovery unit (top_coverage, cg_rec_*)
    top_coverage::sample_recovery(g, in.mode, flags, in.outstanding, out.state,
                                  dl_recovery_model_group_state(handle, int'(g), 1'b0) & 7, r,
                                  out.events);
  endfunction

  function void upset_words(int unsigned g, int corrected, int uncorrectable);
    dl_recovery_model_upset_words(handle, int'(g), corrected, uncorrectable);
  endfunction

  // The members' hold of group slot g in the cycle about to be stepped.
  function bit hold_now(int unsigned g);
    return dl_recovery_model_hold_now(handle, int'(g));
  endfunction

  // The members of group slot g held alone in the cycle about to be stepped.
  function logic [2:0] member_hold_now(int unsigned g);
    return 3'(dl_recovery_model_member_hold_now(handle, int'(g)));
  endfunction

  function void split(int unsigned g);
    dl_recovery_model_split(handle, int'(g));
  endfunction

  function logic [31:0] group_state(int unsigned g, bit sw_irq);
    return 32'(dl_recovery_model_group_state(handle, int'(g), sw_irq));
  endfunction

  function logic [31:0] group_cause(int unsigned g);
    return 32'(dl_recovery_model_group_cause(handle, int'(g)));
  endfunction

  function logic [31:0] corr_count(int unsigned g);
    return 32'(dl_recovery_model_corr_count(handle, int'(g)));
  endfunction

  function logic [31:0] uncorr_count(int unsigned g);
    return 32'(dl_recovery_model_uncorr_count(handle, int'(g)));
  endfunction

  function logic [1:0] status(int unsigned g);
    return 2'(dl_recovery_model_status(handle, int'(g)));
  endfunction
endclass
