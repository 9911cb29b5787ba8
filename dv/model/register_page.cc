// RegisterPage: see register_page.h.
#include "register_page.h"

#include <utility>

namespace dl_model {

RegisterPage::RegisterPage(std::string title, bool ro_write_err)
    : title_(std::move(title)), ro_write_err_(ro_write_err) {}

uint32_t RegisterPage::byte_mask(uint32_t be) {
  uint32_t m = 0;
  for (int b = 0; b < 4; ++b) {
    if ((be >> b) & 1u) m |= 0xFFu << (8 * b);
  }
  return m;
}

void RegisterPage::add(uint32_t offset, const std::string& name, Access access, uint32_t reset,
                       uint32_t writable, uint32_t defined) {
  Register r;
  r.offset = offset;
  r.name = name;
  r.access = access;
  r.reset = reset;
  r.writable = writable;
  r.defined = defined;
  r.value = reset;
  regs_.push_back(r);
}

void RegisterPage::reset() {
  for (Register& r : regs_) r.value = r.reset;
}

Register* RegisterPage::find(uint32_t offset) {
  const uint32_t word = offset & 0xFFCu;
  for (Register& r : regs_) {
    if (r.offset == word) return &r;
  }
  return nullptr;
}

RegPrediction RegisterPage::read(uint32_t offset) {
  RegPrediction p;
  Register* r = find(offset);
  if (r == nullptr) {
    p.err = true;
    p.name = title_ + " offset without a register";
    return p;
  }
  p.name = title_ + " " + r->name;
  if (r->access == Access::kWO || r->access == Access::kW1S) {
    p.value = 0;
    p.mask = 0xFFFFFFFFu;
  } else {
    p.value = r->value;
    p.mask = r->defined;
  }
  predict(*r, p);
  return p;
}

bool RegisterPage::write(uint32_t offset, uint32_t wdata, uint32_t be) {
  Register* r = find(offset);
  if (r == nullptr) return true;
  const uint32_t bytes = byte_mask(be);
  const uint32_t bits = wdata & bytes;
  const bool refused = write_refused(*r, bits, bytes);
  switch (r->access) {
    case Access::kRO:
      if (ro_write_err_) return true;
      break;
    case Access::kRW:
      r->value = (r->value & ~(bytes & r->writable)) | (bits & r->writable);
      break;
    case Access::kRW1C:
      r->value &= ~(bits & r->writable);
      break;
    case Access::kWO:
    case Access::kW1S:
      break;
  }
  on_write(*r, bits, bytes);
  return refused;
}

std::string RegisterPage::observe(uint32_t offset, uint32_t value) { return ""; }

}  // namespace dl_model
