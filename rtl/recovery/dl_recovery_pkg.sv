// dl_recovery_pkg: definitions of the rapid recovery unit.
// Backup word layout (x1 .. x31, next PC, the packed dl_csr_state_t in 32-bit words), the check
// geometry, the sequence states and the register offsets and fields of page PageRecovery.
// No logic, no latency.
package dl_recovery_pkg;

  // ---------------------------------------------------------------------------------------------
  // Backup set layout
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned DataBits = 32;
  localparam int unsigned CodeBits = 39;  // dl_secded_enc: {check[6:0], data[31:0]}
  localparam int unsigned RfWords = 31;  // word r - 1 holds xr
  localparam int unsigned PcWord = 31;
  localparam int unsigned CsrWord0 = 32;
  localparam int unsigned CsrWords = (dl_pkg::CsrStateBits + DataBits - 1) / DataBits;
  localparam int unsigned BackupWords = CsrWord0 + CsrWords;
  localparam int unsigned WordIdxBits = $clog2(BackupWords);

  // Check: CheckLanes decoders read the set in CheckBeats beats, beat b words
  // CheckLanes * b .. CheckLanes * b + CheckLanes - 1.
  localparam int unsigned CheckLanes = 16;
  localparam int unsigned CheckBeats = (BackupWords + CheckLanes - 1) / CheckLanes;
  localparam int unsigned CheckBeatBits = $clog2(CheckBeats);

  // Restore: two register words per beat, x(2k + 1) and x(2k + 2); beat 15 writes x31 only.
  localparam int unsigned RestoreBeats = (RfWords + 1) / 2;
  localparam int unsigned RestoreBeatBits = $clog2(RestoreBeats);
  // Restore beats before which a mismatch is expected (CSR state not yet in the reports).
  localparam int unsigned RestoreSettleBeats = 3;

  localparam int unsigned MaxRestarts = 3;
  localparam int unsigned RestartBits = 2;
  localparam int unsigned ReplayTimeout = 1024;
  localparam int unsigned ReplayTimerBits = $clog2(ReplayTimeout + 1);
  localparam int unsigned CountBits = 16;  // saturating error counters

  typedef logic [CodeBits-1:0] code_word_t;
  typedef logic [CsrWords*DataBits-1:0] csr_words_t;

  // ---------------------------------------------------------------------------------------------
  // Sequence controller
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RecIdle     = 3'd0,  // backup written from accepted reports
    RecDrain    = 3'd1,  // members held; withdraw and drain; check beats
    RecClear    = 3'd2,  // synchronous clear of every member (one cycle)
    RecRestore  = 3'd3,  // restore beats into every member
    RecSwWait   = 3'd4,  // triple with an uncorrectable word: software recovery requested
    RecSwReload = 3'd5,  // members cleared, software reloads; ends on SP written 0
    RecHeld     = 3'd6   // pair with an uncorrectable word, or restart limit: held until split
  } rec_state_e;

  // ---------------------------------------------------------------------------------------------
  // Registers (page PageRecovery); arrays indexed by group slot at 4-byte strides
  // ---------------------------------------------------------------------------------------------

  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffConfig = 12'h004;
  localparam logic [11:0] OffPolicy = 12'h008;
  localparam logic [11:0] OffIrqEnable = 12'h00C;
  localparam logic [11:0] OffGroupState0 = 12'h010;
  localparam logic [11:0] OffGroupCause0 = 12'h020;
  localparam logic [11:0] OffCorrCount0 = 12'h030;
  localparam logic [11:0] OffUncorrCount0 = 12'h040;
  localparam logic [11:0] OffResync = 12'h050;
  localparam logic [11:0] OffStatus = 12'h054;

  localparam logic [31:0] RecIdValue = 32'h444C_5252;  // "DLRR"

  localparam int unsigned PolicyDeferTripleBit = 0;
  localparam int unsigned IrqEnUncorrBit = 0;
  localparam int unsigned IrqEnDoneBit = 1;
  localparam int unsigned StateLsb = 0;  // GROUP_STATE: [2:0] STATE
  localparam int unsigned StateReplayingBit = 4;
  localparam int unsigned StateEntriesLsb = 8;  // [11:8]
  localparam int unsigned StateRestartsLsb = 12;  // [13:12]
  localparam int unsigned StateSwRecoveryBit = 16;
  localparam int unsigned CauseCodeLsb = 0;  // GROUP_CAUSE: [3:0] code
  localparam int unsigned CauseLockBit = 4;
  localparam int unsigned CauseDoneLsb = 16;  // [31:16] sequences completed
  localparam int unsigned StatusDoneLsb = 0;  // STATUS: [g] DONE
  localparam int unsigned StatusUncorrLsb = 8;  // [8 + g] UNCORR

endpackage
