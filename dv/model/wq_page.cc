// WqPage: see wq_page.h. Behaviour: work-queue document, sections Push, Pop registers and
// addresses, Dispatch, Watermarks events overflow and interrupts, Registers.
#include "wq_page.h"

#include <string>

#include "cluster_config.h"

namespace dl_model {

namespace {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kConfig = 0x004;
constexpr uint32_t kOverflow = 0x008;
constexpr uint32_t kIrq = 0x00C;
constexpr uint32_t kNonEmpty = 0x010;
constexpr uint32_t kWaiting = 0x014;
constexpr uint32_t kQBase = 0x100;
constexpr uint32_t kQStride = 0x20;
constexpr uint32_t kQCfg = 0x00;
constexpr uint32_t kQMark = 0x04;
constexpr uint32_t kQStatus = 0x08;
constexpr uint32_t kQPushed = 0x0C;
constexpr uint32_t kQPopped = 0x10;
constexpr uint32_t kQDropped = 0x14;
constexpr uint32_t kQCtrl = 0x18;
constexpr uint32_t kPopBase = 0x400;
constexpr uint32_t kPopStride = 0x80;
constexpr uint32_t kPop = 0x00;
constexpr uint32_t kTryPop = 0x04;
constexpr uint32_t kPopHi = 0x08;
constexpr uint32_t kPopStatus = 0x0C;
constexpr uint32_t kQPop = 0x20;
constexpr uint32_t kQTryPop = 0x40;
constexpr uint32_t kEmptyValue = 0xFFFFFFFFu;

uint32_t qreg(int q, uint32_t r) { return kQBase + kQStride * static_cast<uint32_t>(q) + r; }
uint32_t preg(int c, uint32_t r) { return kPopBase + kPopStride * static_cast<uint32_t>(c) + r; }
}  // namespace

WqPage::WqPage(int num_cores, int num_srcs, int num_queues, int depth, int num_classes)
    : UnitPage("work queues", num_cores, num_srcs),
      num_queues_(num_queues),
      depth_(depth),
      num_classes_(num_classes) {
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t cores = (1u << num_cores) - 1u;
  const uint32_t qmask = (1u << num_queues) - 1u;
  add(kId, "WQ_ID", Access::kRO, 0x444C5751u, 0, all);
  add(kConfig, "WQ_CONFIG", Access::kRO,
      static_cast<uint32_t>(num_queues) | (log2_of(static_cast<uint32_t>(depth)) << 8) |
          (static_cast<uint32_t>(num_classes) << 12) | (static_cast<uint32_t>(num_cores) << 16),
      0, all);
  add(kOverflow, "WQ_OVERFLOW", Access::kRW1C, 0, qmask, all);
  add(kIrq, "WQ_IRQ", Access::kRO, 0, 0, all);
  add(kNonEmpty, "WQ_NONEMPTY", Access::kRO, 0, 0, all);
  add(kWaiting, "WQ_WAITING", Access::kRO, 0, 0, all);
  const uint32_t cfg_bits = 0x1u | 0x30u | 0xFF00u | (cores << 16) | (3u << 24);
  for (int q = 0; q < num_queues; ++q) {
    const std::string n = "[" + std::to_string(q) + "]";
    add(qreg(q, kQCfg), "QCFG" + n, Access::kRW, 0x00000110u | (cores << 16), cfg_bits, all);
    add(qreg(q, kQMark), "QMARK" + n, Access::kRW, static_cast<uint32_t>(depth), all, all);
    add(qreg(q, kQStatus), "QSTATUS" + n, Access::kRW1C, 0, 0x70000u, 0xFFFFFu);
    add(qreg(q, kQPushed), "QPUSHED" + n, Access::kRO, 0, 0, all);
    add(qreg(q, kQPopped), "QPOPPED" + n, Access::kRO, 0, 0, all);
    add(qreg(q, kQDropped), "QDROPPED" + n, Access::kRO, 0, 0, all);
    add(qreg(q, kQCtrl), "QCTRL" + n, Access::kWO, 0, 0x3u, all);
  }
  for (int c = 0; c < num_cores; ++c) {
    const std::string n = "[" + std::to_string(c) + "]";
    add(preg(c, kPop), "POP" + n, Access::kRO, 0, 0, all);
    add(preg(c, kTryPop), "TRYPOP" + n, Access::kRO, 0, 0, all);
    add(preg(c, kPopHi), "POP_HI" + n, Access::kRO, 0, 0, all);
    add(preg(c, kPopStatus), "POP_STATUS" + n, Access::kRO, 0, 0, 0x7FFu);
    for (int q = 0; q < num_queues; ++q) {
      const std::string m = "[" + std::to_string(c) + "][" + std::to_string(q) + "]";
      add(preg(c, kQPop + 4u * static_cast<uint32_t>(q)), "QPOP" + m, Access::kRO, 0, 0, all);
      add(preg(c, kQTryPop + 4u * static_cast<uint32_t>(q)), "QTRYPOP" + m, Access::kRO, 0, 0,
          all);
    }
  }
  reset();
}

void WqPage::reset() {
  UnitPage::reset();
  queues_.assign(static_cast<size_t>(num_queues_), Queue());
  waiting_.assign(static_cast<size_t>(num_cores()), Waiting());
  pop_status_.assign(static_cast<size_t>(num_cores()), 0);
  pop_status_queue_known_.assign(static_cast<size_t>(num_cores()), true);
  pop_hi_.assign(static_cast<size_t>(num_cores()), 0);
  ptr_.assign(4, 0);
  used_.assign(4, 0);
  core_ptr_ = 0;
  event_out_ = 0;
  irq_out_ = false;
  park_out_ = 0;
  pushes_.clear();
  total_pops_.assign(static_cast<size_t>(num_queues_), 0);
  core_pops_.assign(static_cast<size_t>(num_cores()), 0);
  stored_total_ = 0;
  dropped_total_ = 0;
}

uint32_t WqPage::cfg(int q) { return find(qreg(q, kQCfg))->value; }
uint32_t WqPage::high_mark(int q) { return find(qreg(q, kQMark))->value & 0xFFFFu; }
uint32_t WqPage::low_mark(int q) { return find(qreg(q, kQMark))->value >> 16; }

bool WqPage::push(int queue, uint64_t data) {
  PushIn p;
  p.queue = queue;
  p.data = data;
  pushes_.push_back(p);
  // the decision uses the state at the start of the cycle (no other push is accepted in it)
  if (queue >= num_queues_) return true;
  return !enabled(queue) || occupancy(queue) >= depth_;
}

void WqPage::predict(const Register& reg, RegPrediction& p) {
  const uint32_t o = reg.offset;
  uint32_t v = p.value;
  if (o == kOverflow || o == kIrq || o == kNonEmpty) {
    v = 0;
    for (int q = 0; q < num_queues_; ++q) {
      const Queue& s = queues_[static_cast<size_t>(q)];
      bool bit = false;
      if (o == kOverflow) bit = s.overflow;
      if (o == kNonEmpty) bit = !s.data.empty();
      if (o == kIrq) {
        const uint32_t c = cfg(q);
        bit = s.overflow || (s.high && ((c >> 24) & 1u)) || (s.low && ((c >> 25) & 1u));
      }
      if (bit) v |= 1u << q;
    }
  } else if (o == kWaiting) {
    v = 0;
    for (int c = 0; c < num_cores(); ++c) {
      const Waiting& w = waiting_[static_cast<size_t>(c)];
      if (w.valid) v |= 1u << c;
      if (w.valid && w.parked) v |= 1u << (8 + c);
    }
  } else if (o >= kQBase && o < kQBase + kQStride * static_cast<uint32_t>(num_queues_)) {
    const int q = static_cast<int>((o - kQBase) / kQStride);
    const Queue& s = queues_[static_cast<size_t>(q)];
    switch (o & 0x1Fu) {
      case kQStatus:
        v = static_cast<uint32_t>(s.data.size()) | (s.overflow ? 1u << 16 : 0u) |
            (s.high ? 1u << 17 : 0u) | (s.low ? 1u << 18 : 0u) |
            (static_cast<int>(s.data.size()) >= depth_ ? 1u << 19 : 0u);
        break;
      case kQPushed: v = s.pushed; break;
      case kQPopped: v = s.popped; break;
      case kQDropped: v = s.dropped; break;
      default: break;
    }
  } else if (o >= kPopBase) {
    const int c = static_cast<int>((o - kPopBase) / kPopStride);
    const uint32_t r = (o - kPopBase) % kPopStride;
    if (r == kPopHi) v = pop_hi_[static_cast<size_t>(c)];
    if (r == kPopStatus) {
      v = pop_status_[static_cast<size_t>(c)];
      if (!pop_status_queue_known_[static_cast<size_t>(c)]) p.mask &= ~0x700u;
    }
    if (r != kPopHi && r != kPopStatus) v = kEmptyValue;  // pop offsets read by another requester
  }
  p.value = v;
}

RegPrediction WqPage::answer_value(uint32_t rdata, bool err, const char* what) {
  RegPrediction p;
  p.value = rdata;
  p.err = err;
  p.mask = err ? 0u : 0xFFFFFFFFu;
  p.name = title() + " " + what;
  return p;
}

// A request accepted in this cycle: plain accesses answered with the values of this cycle
// (writes applied at the edge, after the decision), pops by the block's core start waiting.
void WqPage::accept(int src) {
  const RegAccess& a = pend(src).acc;
  uint32_t o = a.offset & 0xFFCu;
  if (a.alias) {
    const uint32_t w = a.offset & 0x3FCu;
    if (!is_core(src) || w >= kPopStride) {
      answer(src, answer_value(0, true, "alias offset without a register"));
      return;
    }
    o = preg(src, w);
  }
  Register* r = find(o);
  if (r == nullptr) {
    // QPOP or QTRYPOP of an absent queue read by the block's own core: a directed pop of a
    // queue that does not exist (ERROR); by anyone else an offset without a register
    if (!a.we && o >= kPopBase && o < kPopBase + kPopStride * static_cast<uint32_t>(num_cores())) {
      const int c = static_cast<int>((o - kPopBase) / kPopStride);
      const uint32_t rr = (o - kPopBase) % kPopStride;
      if (src == c && rr >= kQPop && rr < kQTryPop + 0x20u) {
        set_pop_result(c, kResultError, static_cast<int>(((rr - kQPop) % 0x20u) / 4u), true, 0);
      }
    }
    answer(src, answer_value(0, true, "offset without a register"));
    return;
  }
  if (a.we) {
    RegPrediction p = answer_value(0, false, "write");
    p.mask = 0;
    answer(src, p);
    return;  // applied in unit_step at the edge
  }
  if (o >= kPopBase) {
    const int c = static_cast<int>((o - kPopBase) / kPopStride);
    const uint32_t rr = (o - kPopBase) % kPopStride;
    const bool is_pop = rr == kPop || rr == kTryPop || rr >= kQPop;
    if (is_pop && src == c) {
      Waiting& w = waiting_[static_cast<size_t>(c)];
      w = Waiting();
      w.valid = true;
      w.blocking = (rr == kPop || (rr >= kQPop && rr < kQTryPop)) && !a.try_only;
      w.directed = rr >= kQPop;
      w.queue = w.directed ? static_cast<int>(((rr - kQPop) % 0x20u) / 4u) : 0;
      w.since = cycle();
      w.parked = false;
      pend(src).executed = true;
      if (withdraw(src)) w_at_accept_ |= 1u << src;
      return;
    }
  }
  answer(src, table_access(o, a));
}

uint32_t WqPage::eligible(int c) {
  const Waiting& w = waiting_[static_cast<size_t>(c)];
  uint32_t e = 0;
  if (!w.valid || w.since >= cycle()) return 0;
  for (int q = 0; q < num_queues_; ++q) {
    if (w.directed && q != w.queue) continue;
    if (enabled(q) && !queues_[static_cast<size_t>(q)].data.empty() && ((affinity(q) >> c) & 1u)) {
      e |= 1u << q;
    }
  }
  return e;
}

int WqPage::choose_queue(uint32_t e) {
  int best = 4;
  for (int q = 0; q < num_queues_; ++q) {
    if (((e >> q) & 1u) && cls(q) < best) best = cls(q);
  }
  const int p = ptr_[static_cast<size_t>(best)];
  for (int i = 0; i < num_queues_; ++i) {
    const int q = (p + i) % num_queues_;
    if (((e >> q) & 1u) && cls(q) == best) return q;
  }
  return -1;
}

void WqPage::account_pop(int q) {
  const int k = cls(q);
  int& ptr = ptr_[static_cast<size_t>(k)];
  int& used = used_[static_cast<size_t>(k)];
  const int w = weight(q);
  if (q == ptr) {
    ++used;
    if (used >= w) {
      ptr = (q + 1) % num_queues_;
      used = 0;
    }
  } else if (w == 1) {
    ptr = (q + 1) % num_queues_;
    used = 0;
  } else {
    ptr = q;
    used = 1;
  }
}

void WqPage::set_pop_result(int c, uint32_t result, int queue, bool queue_known, uint32_t hi) {
  const size_t i = static_cast<size_t>(c);
  pop_status_[i] = result | (static_cast<uint32_t>(queue & 7) << 8);
  pop_status_queue_known_[i] = queue_known;
  if (result == kResultDesc) pop_hi_[i] = hi;
}

void WqPage::unit_step() {
  // 1. requests accepted in this cycle
  w_at_accept_ &= 0;
  std::deque<int> writes;
  while (!exec_q_.empty()) {
    const int src = exec_q_.front();
    exec_q_.pop_front();
    accept(src);
    if (pend(src).acc.we && pend(src).answered && !pend(src).pred.err) writes.push_back(src);
  }
  for (int c = 0; c < num_cores(); ++c) {
    if ((w_at_accept_ >> c) & 1u) waiting_[static_cast<size_t>(c)].blocking_withdrawn = true;
  }
  // 2. registered outputs of the next cycle from the flags of this one
  bool irq_next = false;
  uint32_t event_next = 0;
  std::vector<int> occ_now(static_cast<size_t>(num_queues_));
  for (int q = 0; q < num_queues_; ++q) {
    Queue& s = queues_[static_cast<size_t>(q)];
    const uint32_t c = cfg(q);
    irq_next |= s.overflow || (s.high && ((c >> 24) & 1u)) || (s.low && ((c >> 25) & 1u));
    occ_now[static_cast<size_t>(q)] = static_cast<int>(s.data.size());
  }
  // 3. the decision of this cycle
  std::vector<uint32_t> e(static_cast<size_t>(num_cores()));
  int chosen = -1;
  for (int i = 0; i < num_cores(); ++i) {
    const int c = (core_ptr_ + i) % num_cores();
    e[static_cast<size_t>(c)] = eligible(c);
    if (chosen < 0 && e[static_cast<size_t>(c)] != 0) chosen = c;
  }
  int popped_queue = -1;
  if (chosen >= 0) {
    const int q = choose_queue(e[static_cast<size_t>(chosen)]);
    Queue& s = queues_[static_cast<size_t>(q)];
    const uint64_t d = s.data.front();
    s.data.pop_front();
    ++s.popped;
    ++total_pops_[static_cast<size_t>(q)];
    ++core_pops_[static_cast<size_t>(chosen)];
    popped_queue = q;
    account_pop(q);
    core_ptr_ = (chosen + 1) % num_cores();
    waiting_[static_cast<size_t>(chosen)] = Waiting();
    set_pop_result(chosen, kResultDesc, q, true, static_cast<uint32_t>(d >> 32));
    answer(chosen, answer_value(static_cast<uint32_t>(d), false, "pop descriptor"));
  }
  (void)popped_queue;
  for (int c = 0; c < num_cores(); ++c) {
    Waiting& w = waiting_[static_cast<size_t>(c)];
    if (!w.valid || w.since >= cycle() || c == chosen) continue;
    if (withdraw(c) || w.blocking_withdrawn) {
      if (w.blocking) {
        set_pop_result(c, kResultRetry, 0, false, 0);
        answer(c, answer_value(kEmptyValue, false, "withdrawn pop"));
        w = Waiting();
        continue;
      }
    }
    if (w.directed && (!enabled(w.queue) || ((affinity(w.queue) >> c) & 1u) == 0)) {
      set_pop_result(c, kResultError, w.queue, true, 0);
      answer(c, answer_value(0, true, "directed pop error"));
      w = Waiting();
      continue;
    }
    if (!w.blocking && e[static_cast<size_t>(c)] == 0) {
      set_pop_result(c, kResultEmpty, 0, false, 0);
      answer(c, answer_value(kEmptyValue, false, "empty try-pop"));
      w = Waiting();
      continue;
    }
    if (w.blocking) {
      w.parked = true;
      park(c);
    }
  }
  // 4. pushes of this cycle (decided from the state at the start of the cycle)
  std::vector<uint64_t> stored;
  std::vector<int> stored_q;
  for (const PushIn& p : pushes_) {
    if (p.queue >= num_queues_) {
      ++dropped_total_;
      continue;
    }
    Queue& s = queues_[static_cast<size_t>(p.queue)];
    if (!enabled(p.queue) || occ_now[static_cast<size_t>(p.queue)] >= depth_) {
      ++s.dropped;
      ++dropped_total_;
      if (enabled(p.queue)) s.overflow = true;
      continue;
    }
    stored.push_back(p.data);
    stored_q.push_back(p.queue);
  }
  pushes_.clear();
  // 5. watermark crossings seen in this cycle (occupancy of the last cycle and of this one)
  for (int q = 0; q < num_queues_; ++q) {
    Queue& s = queues_[static_cast<size_t>(q)];
    const int prev = s.occ_prev;
    const int now = occ_now[static_cast<size_t>(q)];
    const int hi = static_cast<int>(high_mark(q));
    const int lo = static_cast<int>(low_mark(q));
    const bool high_x = prev < hi && now >= hi;
    const bool low_x = prev > lo && now <= lo;
    if (high_x) s.high = true;
    if (low_x) s.low = true;
    if ((prev == 0 && now > 0) || high_x) event_next |= 1u << q;
    s.occ_prev = now;
  }
  // 6. register writes of this cycle (edge), flushes before the pushes of the cycle
  for (int src : writes) {
    const RegAccess& a = pend(src).acc;
    const uint32_t o = a.offset & 0xFFCu;
    (void)write(o, a.wdata, a.be);
  }
  for (size_t i = 0; i < stored.size(); ++i) {
    Queue& s = queues_[static_cast<size_t>(stored_q[i])];
    s.data.push_back(stored[i]);
    ++s.pushed;
    ++stored_total_;
  }
  event_out_ = event_next;
  irq_out_ = irq_next;
  park_out_ = parked();
}

void WqPage::on_write(Register& reg, uint32_t bits, uint32_t bytes) {
  const uint32_t o = reg.offset;
  if (o == kOverflow) {
    for (int q = 0; q < num_queues_; ++q) {
      if ((bits >> q) & 1u) queues_[static_cast<size_t>(q)].overflow = false;
    }
    return;
  }
  if (o < kQBase || o >= kQBase + kQStride * static_cast<uint32_t>(num_queues_)) return;
  const int q = static_cast<int>((o - kQBase) / kQStride);
  Queue& s = queues_[static_cast<size_t>(q)];
  switch (o & 0x1Fu) {
    case kQCfg: {
      const uint32_t k = (reg.value >> 4) & 3u;
      if (static_cast<int>(k) >= num_classes_) {
        reg.value = (reg.value & ~0x30u) | (static_cast<uint32_t>(num_classes_ - 1) << 4);
      }
      break;
    }
    case kQStatus:
      if ((bits >> 16) & 1u) s.overflow = false;
      if ((bits >> 17) & 1u) s.high = false;
      if ((bits >> 18) & 1u) s.low = false;
      break;
    case kQCtrl:
      if (bits & 1u) s.data.clear();
      if ((bits >> 1) & 1u) {
        s.pushed = 0;
        s.popped = 0;
        s.dropped = 0;
      }
      break;
    default:
      break;
  }
  (void)bytes;
}

}  // namespace dl_model
