// EventPage: see event_page.h. Behaviour: event-unit document, sections Interrupt outputs,
// Register access pipeline, Blocking reads (barriers, event buffers), Timer and software
// interrupts, Registers.
#include "event_page.h"

#include <string>

namespace dl_model {

namespace {
constexpr uint32_t kEvInfo = 0x000;
constexpr uint32_t kEvTrigger = 0x004;
constexpr uint32_t kMtimeLo = 0x010;
constexpr uint32_t kMtimeHi = 0x014;
constexpr uint32_t kHostMask = 0x020;
constexpr uint32_t kHostBuffer = 0x024;
constexpr uint32_t kHostClear = 0x028;
constexpr uint32_t kBarBase = 0x100;
constexpr uint32_t kBarStride = 0x10;
constexpr uint32_t kBarMask = 0x0;
constexpr uint32_t kBarArrived = 0x4;
constexpr uint32_t kBarWaitOff = 0x8;
constexpr uint32_t kCoreBase = 0x200;
constexpr uint32_t kCoreStride = 0x20;
constexpr uint32_t kEvMask = 0x00;
constexpr uint32_t kEvBuffer = 0x04;
constexpr uint32_t kEvClear = 0x08;
constexpr uint32_t kEvWaitOff = 0x0C;
constexpr uint32_t kMsip = 0x10;
constexpr uint32_t kCmpLo = 0x14;
constexpr uint32_t kCmpHi = 0x18;
constexpr uint32_t kAliasWindow = 0x3FF;
constexpr int kEventLines = 32;
}  // namespace

EventPage::EventPage(int num_cores, int num_srcs, int num_barriers)
    : UnitPage("event unit", num_cores, num_srcs), num_barriers_(num_barriers) {
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t cores = (1u << num_cores) - 1u;
  add(kEvInfo, "EV_INFO", Access::kRO,
      static_cast<uint32_t>(num_cores) | (static_cast<uint32_t>(num_barriers) << 4) |
          (static_cast<uint32_t>(kEventLines) << 8),
      0, all);
  add(kEvTrigger, "EV_TRIGGER", Access::kWO, 0, 0x01FF00FFu, all);
  add(kMtimeLo, "MTIME_LO", Access::kRW, 0, all, all);
  add(kMtimeHi, "MTIME_HI", Access::kRW, 0, all, all);
  add(kHostMask, "EV_HOST_MASK", Access::kRW, 0, all, all);
  add(kHostBuffer, "EV_HOST_BUFFER", Access::kRO, 0, 0, all);
  add(kHostClear, "EV_HOST_CLEAR", Access::kWO, 0, all, all);
  for (int b = 0; b < num_barriers; ++b) {
    const uint32_t o = kBarBase + kBarStride * static_cast<uint32_t>(b);
    const std::string n = "[" + std::to_string(b) + "]";
    add(o + kBarMask, "BAR_MASK" + n, Access::kRW, 0, cores, all);
    add(o + kBarArrived, "BAR_ARRIVED" + n, Access::kRO, 0, 0, all);
    add(o + kBarWaitOff, "BAR_WAIT" + n, Access::kRO, 0, 0, all);
  }
  for (int c = 0; c < num_cores; ++c) {
    const uint32_t o = kCoreBase + kCoreStride * static_cast<uint32_t>(c);
    const std::string n = "[" + std::to_string(c) + "]";
    add(o + kEvMask, "EV_MASK" + n, Access::kRW, 0, all, all);
    add(o + kEvBuffer, "EV_BUFFER" + n, Access::kRO, 0, 0, all);
    add(o + kEvClear, "EV_CLEAR" + n, Access::kWO, 0, all, all);
    add(o + kEvWaitOff, "EV_WAIT" + n, Access::kRO, 0, 0, all);
    add(o + kMsip, "MSIP" + n, Access::kRW, 0, 0x1, all);
    add(o + kCmpLo, "MTIMECMP_LO" + n, Access::kRW, all, all, all);
    add(o + kCmpHi, "MTIMECMP_HI" + n, Access::kRW, all, all, all);
  }
  reset();
}

void EventPage::reset() {
  UnitPage::reset();
  const size_t n = static_cast<size_t>(num_cores());
  mtime_ = 0;
  buffer_.assign(n, 0);
  wait_bar_.assign(static_cast<size_t>(num_srcs()), -1);
  wait_ev_.assign(static_cast<size_t>(num_srcs()), false);
  timer_out_.assign(n, false);
  event_out_.assign(n, false);
  consumed_.assign(n, 0);
  cleared_.assign(n, 0);
  helper_irq_out_ = 0;
  recovery_irq_out_ = 0;
  park_out_ = 0;
  host_buffer_ = 0;
  host_irq_out_ = false;
  sw_pulse_host_ = false;
  host_cleared_ = 0;
  pulses_ = helper_irq_ = recovery_irq_ = helper_ = 0;
}

void EventPage::set_inputs(uint32_t pulses, uint32_t helper_irq, uint32_t recovery_irq,
                           uint32_t helper) {
  pulses_ = pulses & 0x00FFFF00u;  // lines 8 .. 23 from the units; 24 .. 31 never set
  helper_irq_ = helper_irq;
  recovery_irq_ = recovery_irq;
  helper_ = helper;
}

uint32_t EventPage::irq_out(int s) const {
  const size_t c = static_cast<size_t>(s);
  const uint32_t msip = const_cast<EventPage*>(this)->reg_value(
      kCoreBase + kCoreStride * static_cast<uint32_t>(s) + kMsip);
  uint32_t v = 0;
  if (msip & 1u) v |= 1u << 18;
  if (timer_out_[c]) v |= 1u << 17;
  if ((helper_irq_out_ >> s) & 1u) v |= 1u << 0;
  if ((recovery_irq_out_ >> s) & 1u) v |= 1u << 1;
  if (event_out_[c]) v |= 1u << 2;
  return v;
}

uint32_t EventPage::reg_value(uint32_t offset) {
  Register* r = find(offset);
  return r == nullptr ? 0u : r->value;
}

void EventPage::set_reg(uint32_t offset, uint32_t value) {
  Register* r = find(offset);
  if (r != nullptr) r->value = value;
}

uint32_t EventPage::effective_mask(int b) const {
  const uint32_t o = kBarBase + kBarStride * static_cast<uint32_t>(b) + kBarMask;
  return const_cast<EventPage*>(this)->reg_value(o) & ~helper_;
}

uint32_t EventPage::arrived(int b) const {
  uint32_t m = 0;
  for (int s = 0; s < num_cores(); ++s) {
    if (wait_bar_[static_cast<size_t>(s)] == b) m |= 1u << s;
  }
  return m;
}

void EventPage::predict(const Register& reg, RegPrediction& p) {
  const uint32_t o = reg.offset;
  if (o == kMtimeLo) p.value = static_cast<uint32_t>(mtime_);
  if (o == kMtimeHi) p.value = static_cast<uint32_t>(mtime_ >> 32);
  if (o >= kBarBase && o < kBarBase + kBarStride * static_cast<uint32_t>(num_barriers_) &&
      (o & 0xFu) == kBarArrived) {
    p.value = arrived(static_cast<int>((o - kBarBase) / kBarStride));
  }
  if (o == kHostBuffer) p.value = host_buffer_;
  if (o >= kCoreBase && (o & 0x1Fu) == kEvBuffer) {
    p.value = buffer_[(o - kCoreBase) / kCoreStride];
  }
}

EventPage::Decoded EventPage::decode(const RegAccess& a) const {
  Decoded d;
  uint32_t o = a.offset & 0xFFCu;
  if (a.alias) {
    const uint32_t w = a.offset & kAliasWindow & ~3u;
    if (!is_core(a.src)) return d;
    if (w <= kCmpHi) {
      o = kCoreBase + kCoreStride * static_cast<uint32_t>(a.src) + w;
    } else if (w >= kBarBase && w < kBarBase + kBarStride * static_cast<uint32_t>(num_barriers_) &&
               (w & 0xFu) <= kBarWaitOff) {
      o = w;
    } else {
      return d;
    }
  }
  if (const_cast<EventPage*>(this)->find(o) == nullptr) return d;
  d.ok = true;
  d.offset = o;
  if (o >= kBarBase && o < kCoreBase && (o & 0xFu) == kBarWaitOff) {
    d.kind = kBarWait;
    d.index = static_cast<int>((o - kBarBase) / kBarStride);
  } else if (o >= kCoreBase && (o & 0x1Fu) == kEvWaitOff) {
    d.kind = kEvWait;
    d.index = static_cast<int>((o - kCoreBase) / kCoreStride);
  }
  return d;
}

void EventPage::execute(int src) {
  const RegAccess& a = pend(src).acc;
  const Decoded d = decode(a);
  RegPrediction p;
  p.name = title() + " offset " + std::to_string(a.offset) + (a.alias ? " (alias)" : "");
  if (!d.ok) {
    p.err = true;
    p.mask = 0;
    answer(src, p);
    return;
  }
  const bool blocking_src = is_core(src) && !a.try_only;
  const bool held_back = is_core(src) && (withdraw(src) || ((helper_ >> src) & 1u));
  if (a.we) {
    // the table's registers change at the end of the cycle (apply in unit_step)
    p.err = false;
    p.mask = 0;
    deferred_ = true;
    deferred_offset_ = d.offset;
    deferred_access_ = a;
    const uint32_t bits = a.wdata & byte_mask(a.be);
    if (d.offset == kMtimeLo || d.offset == kMtimeHi) {
      uint64_t v = mtime_written_ ? mtime_next_ : mtime_;
      const uint32_t half = d.offset == kMtimeLo ? static_cast<uint32_t>(v)
                                                 : static_cast<uint32_t>(v >> 32);
      const uint32_t merged = (half & ~byte_mask(a.be)) | bits;
      if (d.offset == kMtimeLo) {
        v = (v & 0xFFFFFFFF00000000ull) | merged;
      } else {
        v = (v & 0xFFFFFFFFull) | (static_cast<uint64_t>(merged) << 32);
      }
      mtime_written_ = true;
      mtime_next_ = v;
    } else if (d.offset == kEvTrigger) {
      sw_pulse_lines_ |= bits & 0xFFu;
      sw_pulse_cores_ |= (bits >> 16) & 0xFFu;
      if ((bits >> 24) & 1u) sw_pulse_host_ = true;
    } else if (d.offset == kHostClear) {
      host_cleared_ |= bits;
    } else if (d.offset >= kCoreBase && (d.offset & 0x1Fu) == kEvClear) {
      cleared_[(d.offset - kCoreBase) / kCoreStride] |= bits;
    }
    p.name = title() + " write";
    answer(src, p);
    return;
  }
  if (d.kind == kBarWait) {
    const int b = d.index;
    p.name = title() + " BAR_WAIT[" + std::to_string(b) + "]";
    p.mask = 0xFFFFFFFFu;
    if (!is_core(src)) {
      p.value = kRetryValue;
      answer(src, p);
      return;
    }
    const uint32_t e = effective_mask(b);
    if (((e >> src) & 1u) == 0) {
      p.err = true;
      p.value = 0;
      p.mask = 0;
      answer(src, p);
      return;
    }
    const uint32_t a_set = arrived(b) | (1u << src);
    if ((e & ~a_set) == 0) {
      p.value = 0;
      answer(src, p);
      complete_barriers(src, b);
      return;
    }
    if (blocking_src && !held_back) {
      wait_bar_[static_cast<size_t>(src)] = b;
      park(src);
      return;
    }
    p.value = kRetryValue;
    answer(src, p);
    return;
  }
  if (d.kind == kEvWait) {
    const int c = d.index;
    const uint32_t mask = reg_value(kCoreBase + kCoreStride * static_cast<uint32_t>(c) + kEvMask);
    const uint32_t v = buffer_[static_cast<size_t>(c)] & mask & ~consumed_[static_cast<size_t>(c)];
    p.name = title() + " EV_WAIT[" + std::to_string(c) + "]";
    p.mask = 0xFFFFFFFFu;
    if (v != 0) {
      p.value = v;
      consumed_[static_cast<size_t>(c)] |= v;
      answer(src, p);
      return;
    }
    if (blocking_src && src == c && !held_back) {
      wait_ev_[static_cast<size_t>(src)] = true;
      park(src);
      return;
    }
    p.value = kRetryValue;
    answer(src, p);
    return;
  }
  p = table_access(d.offset, a);
  answer(src, p);
}

// Barriers that complete in this cycle: E != 0 and every effective participant arrived.
void EventPage::complete_barriers(int exec_src, int exec_bar) {
  for (int b = 0; b < num_barriers_; ++b) {
    const uint32_t e = effective_mask(b);
    uint32_t a_set = arrived(b);
    if (b == exec_bar) a_set |= 1u << exec_src;
    // A != 0 and E & ~A == 0 (an emptied effective mask releases the parked arrivals)
    if (a_set == 0 || (e & ~a_set) != 0) continue;
    for (int s = 0; s < num_cores(); ++s) {
      if (wait_bar_[static_cast<size_t>(s)] != b) continue;
      RegPrediction p;
      p.name = title() + " BAR_WAIT[" + std::to_string(b) + "] release";
      p.value = 0;
      p.mask = 0xFFFFFFFFu;
      wait_bar_[static_cast<size_t>(s)] = -1;
      answer(s, p);
    }
  }
}

void EventPage::evaluate_waits() {
  for (int s = 0; s < num_cores(); ++s) {
    if (!wait_ev_[static_cast<size_t>(s)]) continue;
    if (consumed_[static_cast<size_t>(s)] != 0) continue;  // a non-blocking wait ran this cycle
    const uint32_t mask = reg_value(kCoreBase + kCoreStride * static_cast<uint32_t>(s) + kEvMask);
    const uint32_t v = buffer_[static_cast<size_t>(s)] & mask;
    if (v == 0) continue;
    RegPrediction p;
    p.name = title() + " EV_WAIT[" + std::to_string(s) + "] parked";
    p.value = v;
    p.mask = 0xFFFFFFFFu;
    consumed_[static_cast<size_t>(s)] |= v;
    wait_ev_[static_cast<size_t>(s)] = false;
    answer(s, p);
  }
}

void EventPage::apply_withdraws() {
  for (int s = 0; s < num_cores(); ++s) {
    const bool waiting = wait_bar_[static_cast<size_t>(s)] >= 0 || wait_ev_[static_cast<size_t>(s)];
    if (!waiting || !(withdraw(s) || ((helper_ >> s) & 1u))) continue;
    RegPrediction p;
    p.name = title() + " withdrawn parked read";
    p.value = kRetryValue;
    p.mask = 0xFFFFFFFFu;
    wait_bar_[static_cast<size_t>(s)] = -1;
    wait_ev_[static_cast<size_t>(s)] = false;
    answer(s, p);
  }
}

void EventPage::unit_step() {
  const size_t n = static_cast<size_t>(num_cores());
  for (size_t c = 0; c < n; ++c) {
    consumed_[c] = 0;
    cleared_[c] = 0;
  }
  sw_pulse_lines_ = 0;
  sw_pulse_cores_ = 0;
  sw_pulse_host_ = false;
  host_cleared_ = 0;
  mtime_written_ = false;
  // Registered outputs of the next cycle from the registers of this one (before the writes
  // of this cycle take effect).
  std::vector<bool> timer_next(n);
  std::vector<bool> event_next(n);
  for (size_t c = 0; c < n; ++c) {
    const uint32_t o = kCoreBase + kCoreStride * static_cast<uint32_t>(c);
    const uint64_t cmp = (static_cast<uint64_t>(reg_value(o + kCmpHi)) << 32) | reg_value(o + kCmpLo);
    timer_next[c] = mtime_ >= cmp;
    event_next[c] = (buffer_[c] & reg_value(o + kEvMask)) != 0;
  }
  const bool host_irq_next = (host_buffer_ & reg_value(kHostMask)) != 0;
  // The one request that executes in this cycle (accepted in an earlier cycle); the barrier
  // and wait evaluations of this cycle see the registers of this cycle.
  deferred_ = false;
  if (!exec_q_.empty() && pend(exec_q_.front()).acc.cycle < cycle()) {
    const int exec_src = exec_q_.front();
    exec_q_.pop_front();
    execute(exec_src);
  }
  complete_barriers(-1, -1);
  evaluate_waits();
  apply_withdraws();
  // end of the cycle
  if (deferred_) (void)table_access(deferred_offset_, deferred_access_);
  for (size_t c = 0; c < n; ++c) {
    uint32_t pulses = pulses_;
    if ((sw_pulse_cores_ >> c) & 1u) pulses |= sw_pulse_lines_;
    buffer_[c] = (buffer_[c] & ~consumed_[c] & ~cleared_[c]) | pulses;
    timer_out_[c] = timer_next[c];
    event_out_[c] = event_next[c];
  }
  host_buffer_ = (host_buffer_ & ~host_cleared_) | pulses_ | (sw_pulse_host_ ? sw_pulse_lines_ : 0u);
  host_irq_out_ = host_irq_next;
  helper_irq_out_ = helper_irq_;
  recovery_irq_out_ = recovery_irq_;
  mtime_ = mtime_written_ ? mtime_next_ : mtime_ + 1;
  park_out_ = parked();
}

}  // namespace dl_model
