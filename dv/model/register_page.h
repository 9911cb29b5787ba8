// RegisterPage: one register target (a 4 KiB page) as its document gives it: a table of 32-bit
// registers, each with its offset, name, access type, reset value, writable bits and defined
// bits (the bits whose read value the document fixes). read() predicts a read, write() applies
// a write with its byte enables, observe() takes the value a read returned (for registers whose
// value the model bounds rather than knows). Offsets without a register answer err; a write to
// a read-only register is ignored, or answers err where the page's document says so. Units
// derive from it and add the side effects of their registers through the hooks.
#ifndef DL_MODEL_REGISTER_PAGE_H
#define DL_MODEL_REGISTER_PAGE_H

#include <cstdint>
#include <string>
#include <vector>

#include "reg_prediction.h"

namespace dl_model {

enum class Access { kRO, kRW, kWO, kRW1C, kW1S };

struct Register {
  uint32_t offset = 0;
  std::string name;
  Access access = Access::kRO;
  uint32_t reset = 0;
  uint32_t writable = 0;  // bits a write changes (RW: set, RW1C: cleared)
  uint32_t defined = 0;   // bits whose read value is compared
  uint32_t value = 0;
};

class RegisterPage {
 public:
  RegisterPage(std::string title, bool ro_write_err);
  virtual ~RegisterPage() = default;

  virtual void reset();
  RegPrediction read(uint32_t offset);
  bool write(uint32_t offset, uint32_t wdata, uint32_t be);  // true: err
  // The value a read of offset returned; a non-empty result is an error message.
  virtual std::string observe(uint32_t offset, uint32_t value);
  virtual bool irq_level() const { return false; }
  const std::string& title() const { return title_; }
  const std::vector<Register>& registers() const { return regs_; }

  static uint32_t byte_mask(uint32_t be);

 protected:
  void add(uint32_t offset, const std::string& name, Access access, uint32_t reset,
           uint32_t writable, uint32_t defined);
  Register* find(uint32_t offset);
  // Hooks: the read value of registers driven by hardware state; side effects of a write
  // (bits: wdata masked by the byte enables; called after the generic update).
  virtual void predict(const Register& reg, RegPrediction& p) {}
  virtual void on_write(Register& reg, uint32_t bits, uint32_t bytes) {}
  // The error response of a write to a register that exists, where the page's document gives
  // one (evaluated before the write takes effect); none by default.
  virtual bool write_refused(const Register& reg, uint32_t bits, uint32_t bytes) { return false; }

 private:
  std::string title_;
  bool ro_write_err_;
  std::vector<Register> regs_;
};

}  // namespace dl_model

#endif
