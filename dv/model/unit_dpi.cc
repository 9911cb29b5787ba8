// DPI-C layer of the unit models at their register ports (event unit, interrupt controller,
// work queues), on the cluster model's handle: the top-level target monitor
// (dv/top/top_unit_monitor.svh) calls them every clk_core cycle.
#include <cstdint>
#include <string>

#include "cluster_model.h"
#include "event_page.h"
#include "irq_ctrl_page.h"
#include "svdpi.h"
#include "wq_page.h"

using dl_model::ClusterModel;
using dl_model::EventPage;
using dl_model::IrqCtrlPage;
using dl_model::RegAccess;
using dl_model::UnitPage;
using dl_model::WqPage;

namespace {

constexpr int kPageEvent = 0x3;
constexpr int kPageIrqCtrl = 0x4;
constexpr int kPageWq = 0x5;

ClusterModel* model_of(void* handle) { return static_cast<ClusterModel*>(handle); }

const char* keep(const std::string& s) {
  static std::string text;
  text = s;
  return text.c_str();
}

EventPage* event_of(void* h) {
  return static_cast<EventPage*>(model_of(h)->unit_page(kPageEvent));
}
IrqCtrlPage* irq_of(void* h) {
  return static_cast<IrqCtrlPage*>(model_of(h)->unit_page(kPageIrqCtrl));
}
WqPage* wq_of(void* h) { return static_cast<WqPage*>(model_of(h)->unit_page(kPageWq)); }

}  // namespace

extern "C" {

// The unit models of the pages that have a target (pages_present of the cluster model).
void dl_cluster_model_add_units(void* handle, int num_barriers, int queue_depth, int num_srcs) {
  ClusterModel* m = model_of(handle);
  const dl_model::ClusterConfig& c = m->config();
  m->add_unit(kPageEvent, new EventPage(c.num_cores, num_srcs, num_barriers));
  m->add_unit(kPageIrqCtrl, new IrqCtrlPage(c.num_cores, num_srcs));
  m->add_unit(kPageWq,
              new WqPage(c.num_cores, num_srcs, c.num_queues, queue_depth, c.num_classes));
}

svBit dl_unit_present(void* handle, int page) {
  return model_of(handle)->unit_page(page) != nullptr;
}

void dl_unit_request(void* handle, int page, int src, int offset, svBit we, int be, int wdata,
                     svBit try_only, svBit alias, long long cycle) {
  UnitPage* u = model_of(handle)->unit_page(page);
  if (u == nullptr) return;
  RegAccess a;
  a.src = src;
  a.offset = static_cast<uint32_t>(offset);
  a.we = we != 0;
  a.be = static_cast<uint32_t>(be);
  a.wdata = static_cast<uint32_t>(wdata);
  a.try_only = try_only != 0;
  a.alias = alias != 0;
  u->request(a, static_cast<uint64_t>(cycle));
}

const char* dl_unit_response(void* handle, int page, int src, int rdata, svBit err,
                             long long cycle) {
  UnitPage* u = model_of(handle)->unit_page(page);
  if (u == nullptr) return keep("response of a page without a unit model");
  return keep(u->response(src, static_cast<uint32_t>(rdata), err != 0,
                          static_cast<uint64_t>(cycle)));
}

const char* dl_unit_step(void* handle, int page, long long cycle, int withdraw) {
  UnitPage* u = model_of(handle)->unit_page(page);
  if (u == nullptr) return keep("");
  return keep(u->step(static_cast<uint64_t>(cycle), static_cast<uint32_t>(withdraw)));
}

// Park bits of the current cycle (event unit, work queues).
int dl_unit_park(void* handle, int page) {
  if (page == kPageEvent && event_of(handle) != nullptr) {
    return static_cast<int>(event_of(handle)->park_out());
  }
  if (page == kPageWq && wq_of(handle) != nullptr) {
    return static_cast<int>(wq_of(handle)->park_out());
  }
  return 0;
}

void dl_cluster_model_apply_unit_sources(void* handle) { model_of(handle)->apply_unit_sources(); }

void dl_cluster_model_push_result(void* handle, svBit err) {
  model_of(handle)->push_result(err != 0);
}

svBit dl_cluster_model_result_missing(void* handle) { return model_of(handle)->result_missing(); }

void dl_event_set_inputs(void* handle, int pulses, int helper_irq, int recovery_irq, int helper) {
  if (event_of(handle) == nullptr) return;
  event_of(handle)->set_inputs(static_cast<uint32_t>(pulses), static_cast<uint32_t>(helper_irq),
                               static_cast<uint32_t>(recovery_irq),
                               static_cast<uint32_t>(helper));
}

void dl_irq_set_lines(void* handle, long long lines) {
  if (irq_of(handle) == nullptr) return;
  irq_of(handle)->set_lines(static_cast<uint64_t>(lines));
}

// dl_irq_t of core slot s in the current cycle, packed {software, timer, external,
// platform[15:0]}.
int dl_event_irq(void* handle, int slot) {
  uint32_t v = 0;
  if (event_of(handle) != nullptr) v |= event_of(handle)->irq_out(slot);
  if (irq_of(handle) != nullptr && irq_of(handle)->external(slot)) v |= 1u << 16;
  return static_cast<int>(v);
}

svBit dl_event_irq_host(void* handle) {
  return event_of(handle) != nullptr && event_of(handle)->irq_level();
}

long long dl_event_mtime(void* handle) {
  return event_of(handle) == nullptr ? 0 : static_cast<long long>(event_of(handle)->mtime());
}

int dl_irq_top(void* handle, int t) {
  return irq_of(handle) == nullptr ? 0 : static_cast<int>(irq_of(handle)->top(t));
}

long long dl_irq_pending(void* handle) {
  return irq_of(handle) == nullptr ? 0 : static_cast<long long>(irq_of(handle)->pending());
}

long long dl_irq_claims(void* handle) {
  return irq_of(handle) == nullptr ? 0 : static_cast<long long>(irq_of(handle)->claims());
}

// A push accepted in this cycle: the predicted drop.
svBit dl_wq_push(void* handle, int queue, long long data) {
  if (wq_of(handle) == nullptr) return 1;
  return wq_of(handle)->push(queue, static_cast<uint64_t>(data));
}

int dl_wq_event(void* handle) {
  return wq_of(handle) == nullptr ? 0 : static_cast<int>(wq_of(handle)->event_out());
}

svBit dl_wq_irq(void* handle) { return wq_of(handle) != nullptr && wq_of(handle)->irq_level(); }

long long dl_wq_pops_of(void* handle, int q) {
  return wq_of(handle) == nullptr ? 0 : static_cast<long long>(wq_of(handle)->pops_of(q));
}

long long dl_wq_pops_by(void* handle, int c) {
  return wq_of(handle) == nullptr ? 0 : static_cast<long long>(wq_of(handle)->pops_by(c));
}

int dl_wq_occupancy(void* handle, int q) {
  return wq_of(handle) == nullptr ? 0 : wq_of(handle)->occupancy(q);
}

long long dl_wq_stored(void* handle) {
  return wq_of(handle) == nullptr ? 0 : static_cast<long long>(wq_of(handle)->pushes_stored());
}

long long dl_wq_dropped(void* handle) {
  return wq_of(handle) == nullptr ? 0 : static_cast<long long>(wq_of(handle)->pushes_dropped());
}

}  // extern "C"
