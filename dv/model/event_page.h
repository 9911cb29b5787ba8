// EventPage: the event unit's page PageEvent (0x3) and its window of the alias page, cycle by
// cycle as the event-unit document gives them: the machine timer (mtime, mtimecmp and msip per
// logical core, the timer and software interrupts), the barriers (participant masks, arrivals
// as parked reads, completion, err for non-participants, retry for non-blocking reads and
// withdraws), the event buffers and masks (software events, the unit's event lines, blocking
// wait, consumption) and the platform interrupts it drives (helper, recovery, event). A request
// accepted in cycle a executes in a + 1; writes take effect at its end. irq_out() is the
// registered dl_irq_t of a slot without its external bit (the interrupt controller's). The host
// event buffer and mask (hardware lines, software lines of EV_TRIGGER with bit 24) drive the
// host interrupt (irq_level()).
#ifndef DL_MODEL_EVENT_PAGE_H
#define DL_MODEL_EVENT_PAGE_H

#include <cstdint>
#include <vector>

#include "unit_page.h"

namespace dl_model {

class EventPage : public UnitPage {
 public:
  EventPage(int num_cores, int num_srcs, int num_barriers);

  void reset() override;
  // Inputs of the cycle that step() runs next: event-line pulses (bit l: line l, 8 .. 23),
  // helper and recovery interrupt levels and helper flags per core (bit c).
  void set_inputs(uint32_t pulses, uint32_t helper_irq, uint32_t recovery_irq, uint32_t helper);
  // The registered outputs of the current cycle (after the last step): software, timer and
  // platform bits of core slot s as {software, timer, 0, platform[15:0]}; park bits.
  uint32_t irq_out(int s) const;
  uint32_t park_out() const { return park_out_; }
  uint64_t mtime() const { return mtime_; }
  uint32_t ev_buffer(int c) const { return buffer_[static_cast<size_t>(c)]; }
  // The host interrupt (host event buffer AND mask, registered): source HostIrqEvent.
  bool irq_level() const override { return host_irq_out_; }

 protected:
  void unit_step() override;
  void predict(const Register& reg, RegPrediction& p) override;

 private:
  enum Kind { kNone, kBarWait, kEvWait };
  struct Decoded {
    bool ok = false;
    uint32_t offset = 0;  // page offset of the register
    Kind kind = kNone;
    int index = 0;        // barrier or core
  };
  Decoded decode(const RegAccess& a) const;
  void execute(int src);
  void complete_barriers(int exec_src, int exec_bar);
  void evaluate_waits();
  void apply_withdraws();
  uint32_t effective_mask(int b) const;
  uint32_t arrived(int b) const;
  uint32_t reg_value(uint32_t offset);
  void set_reg(uint32_t offset, uint32_t value);

  int num_barriers_;
  uint64_t mtime_ = 0;
  std::vector<uint32_t> buffer_;
  std::vector<int> wait_bar_;    // per core slot: barrier of a parked BAR_WAIT, or -1
  std::vector<bool> wait_ev_;    // per core slot: a parked EV_WAIT of its own buffer
  std::vector<bool> timer_out_;
  std::vector<bool> event_out_;
  uint32_t helper_irq_out_ = 0;
  uint32_t recovery_irq_out_ = 0;
  uint32_t park_out_ = 0;
  uint32_t host_buffer_ = 0;
  bool host_irq_out_ = false;
  // inputs of the cycle
  uint32_t pulses_ = 0;
  uint32_t helper_irq_ = 0;
  uint32_t recovery_irq_ = 0;
  uint32_t helper_ = 0;
  // effects of the executing cycle, applied at its end
  uint32_t sw_pulse_lines_ = 0;
  uint32_t sw_pulse_cores_ = 0;
  bool sw_pulse_host_ = false;
  uint32_t host_cleared_ = 0;
  std::vector<uint32_t> consumed_;
  std::vector<uint32_t> cleared_;
  bool deferred_ = false;
  uint32_t deferred_offset_ = 0;
  RegAccess deferred_access_;
  bool mtime_written_ = false;
  uint64_t mtime_next_ = 0;
};

}  // namespace dl_model

#endif
