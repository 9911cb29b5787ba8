// WqPage: the work-queue dispatcher (page PageWq, 0x5; the alias page's pop window; the push
// port), cycle by cycle as the work-queue document gives it: queues of 64-bit descriptors with
// enable, class, weight, affinity, watermarks and counters; pushes stored or dropped from the
// occupancy at the start of the cycle; one dispatch decision per cycle over the waiting pops
// (round-robin among cores, class first, weighted round-robin inside a class); blocking pops
// that park, try-pops, directed pops, withdraws; the pop registers; events, flags and the host
// interrupt. Requests and pushes execute in the cycle they are accepted; the decision of cycle
// t sees pops accepted before t and descriptors stored before t. It predicts every pop's
// descriptor and every push's drop.
#ifndef DL_MODEL_WQ_PAGE_H
#define DL_MODEL_WQ_PAGE_H

#include <cstdint>
#include <deque>
#include <vector>

#include "unit_page.h"

namespace dl_model {

class WqPage : public UnitPage {
 public:
  static constexpr uint32_t kResultNone = 0;
  static constexpr uint32_t kResultDesc = 1;
  static constexpr uint32_t kResultEmpty = 2;
  static constexpr uint32_t kResultRetry = 3;
  static constexpr uint32_t kResultError = 4;

  WqPage(int num_cores, int num_srcs, int num_queues, int depth, int num_classes);

  void reset() override;
  // A push accepted in this cycle (before step()); returns the predicted drop (push_rsp_err of
  // the next cycle).
  bool push(int queue, uint64_t data);
  bool irq_level() const override { return irq_out_; }
  uint32_t event_out() const { return event_out_; }
  uint32_t park_out() const { return park_out_; }
  int occupancy(int q) const { return static_cast<int>(queues_[static_cast<size_t>(q)].data.size()); }
  // per queue: descriptors popped (for share measurements)
  uint64_t pops_of(int q) const { return total_pops_[static_cast<size_t>(q)]; }
  // per core: descriptors popped
  uint64_t pops_by(int c) const { return core_pops_[static_cast<size_t>(c)]; }
  uint64_t pushes_stored() const { return stored_total_; }
  uint64_t pushes_dropped() const { return dropped_total_; }

 protected:
  void unit_step() override;
  void predict(const Register& reg, RegPrediction& p) override;
  void on_write(Register& reg, uint32_t bits, uint32_t bytes) override;

 private:
  struct Queue {
    std::deque<uint64_t> data;
    int occ_prev = 0;
    bool overflow = false;
    bool high = false;
    bool low = false;
    uint32_t pushed = 0;
    uint32_t popped = 0;
    uint32_t dropped = 0;
  };
  struct Waiting {
    bool valid = false;
    bool blocking = false;
    bool directed = false;
    int queue = 0;
    bool parked = false;
    bool blocking_withdrawn = false;  // accepted while withdraw was 1: never parks
    uint64_t since = 0;               // acceptance cycle
  };
  struct PushIn {
    int queue;
    uint64_t data;
  };
  uint32_t cfg(int q);
  bool enabled(int q) { return (cfg(q) & 1u) != 0; }
  int cls(int q) { return static_cast<int>((cfg(q) >> 4) & 3u); }
  int weight(int q) {
    const int w = static_cast<int>((cfg(q) >> 8) & 0xFFu);
    return w == 0 ? 1 : w;
  }
  uint32_t affinity(int q) { return (cfg(q) >> 16) & 0xFFu; }
  uint32_t high_mark(int q);
  uint32_t low_mark(int q);
  uint32_t eligible(int c);
  int choose_queue(uint32_t e);
  void account_pop(int q);
  void accept(int src);
  void set_pop_result(int c, uint32_t result, int queue, bool queue_known, uint32_t hi);
  RegPrediction answer_value(uint32_t rdata, bool err, const char* what);

  int num_queues_;
  int depth_;
  int num_classes_;
  std::vector<Queue> queues_;
  std::vector<Waiting> waiting_;
  std::vector<uint32_t> pop_status_;
  std::vector<bool> pop_status_queue_known_;
  std::vector<uint32_t> pop_hi_;
  std::vector<int> ptr_;
  std::vector<int> used_;
  int core_ptr_ = 0;
  uint32_t event_out_ = 0;
  bool irq_out_ = false;
  uint32_t park_out_ = 0;
  std::vector<PushIn> pushes_;  // accepted in this cycle
  uint32_t w_at_accept_ = 0;
  std::vector<uint64_t> total_pops_;
  std::vector<uint64_t> core_pops_;
  uint64_t stored_total_ = 0;
  uint64_t dropped_total_ = 0;
};

}  // namespace dl_model

#endif
