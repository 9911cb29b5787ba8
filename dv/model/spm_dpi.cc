// DPI-C layer of the scratchpad model: a handle (chandle) per SpmModel and one function per
// operation, with plain int and bit arguments. The SystemVerilog side is dv/spm/spm_ref_model.svh.
#include <cstdint>
#include <sstream>
#include <string>

#include "spm_model.h"
#include "svdpi.h"

using dl_model::Amo;
using dl_model::SpmAccess;
using dl_model::SpmConfig;
using dl_model::SpmModel;

namespace {

SpmModel* model_of(void* handle) { return static_cast<SpmModel*>(handle); }

}  // namespace

extern "C" {

void* dl_spm_model_create(int num_cores, int dma_ports, int num_banks, int bank_words,
                          int num_classes) {
  SpmConfig cfg;
  cfg.num_cores = num_cores;
  cfg.dma_ports = dma_ports;
  cfg.num_banks = num_banks;
  cfg.bank_words = bank_words;
  cfg.num_classes = num_classes;
  return new SpmModel(cfg);
}

void dl_spm_model_destroy(void* handle) { delete model_of(handle); }

void dl_spm_model_reset(void* handle) { model_of(handle)->reset(); }

void dl_spm_model_configure(void* handle, int weight0, int weight1, int weight2, int weight3,
                            int urgent_limit, int aging_threshold) {
  const uint8_t weight[SpmConfig::kMaxClasses] = {
      static_cast<uint8_t>(weight0), static_cast<uint8_t>(weight1),
      static_cast<uint8_t>(weight2), static_cast<uint8_t>(weight3)};
  model_of(handle)->configure(weight, urgent_limit & 0xFF, aging_threshold & 0xFF);
}

void dl_spm_model_request(void* handle, int port, svBit valid, int addr, svBit we, int be,
                          int wdata, int amo, int qos_class, svBit cancel) {
  SpmAccess a;
  a.valid = valid != 0;
  a.addr = static_cast<uint32_t>(addr);
  a.we = we != 0;
  a.be = static_cast<uint32_t>(be) & 0xFu;
  a.wdata = static_cast<uint32_t>(wdata);
  a.amo = static_cast<Amo>(amo & 0xF);
  a.qos_class = qos_class & 0x3;
  a.cancel = cancel != 0;
  model_of(handle)->set_request(port, a);
}

void dl_spm_model_resv_clear(void* handle, int core_mask) {
  model_of(handle)->set_resv_clear(static_cast<uint32_t>(core_mask));
}

void dl_spm_model_step(void* handle) { model_of(handle)->step(); }

svBit dl_spm_model_granted(void* handle, int port) { return model_of(handle)->granted(port); }

svBit dl_spm_model_response(void* handle, int port, int* rdata, svBit* checked) {
  const SpmModel::Response& r = model_of(handle)->response(port);
  *rdata = static_cast<int>(r.rdata);
  *checked = r.checked;
  return r.valid;
}

svBit dl_spm_model_word(void* handle, int word, int* data) {
  const SpmModel* m = model_of(handle);
  *data = static_cast<int>(m->memory().read(static_cast<uint32_t>(word)));
  return m->memory().known(static_cast<uint32_t>(word));
}

int dl_spm_model_wait(void* handle, int port) { return model_of(handle)->wait(port); }

svBit dl_spm_model_reservation(void* handle, int core, int* word) {
  const SpmModel* m = model_of(handle);
  *word = static_cast<int>(m->reservations().word(core));
  return m->reservations().valid(core);
}

svBit dl_spm_model_bank_busy(void* handle, int bank) {
  return model_of(handle)->arbiter(bank).busy();
}

// Arbiter state of a bank after the last step, as text for trace messages.
const char* dl_spm_model_describe_bank(void* handle, int bank) {
  static std::string text;
  const dl_model::SpmArbiter& a = model_of(handle)->arbiter(bank);
  std::ostringstream out;
  out << "busy " << a.busy() << " run " << a.run() << " due " << a.due() << " kptr " << a.class_pointer() << " credit";
  for (int c = 1; c < model_of(handle)->config().num_classes; ++c) out << " " << a.credit(c);
  text = out.str();
  return text.c_str();
}

int dl_spm_model_step_grants(void* handle, int cls) { return model_of(handle)->step_grants(cls); }

int dl_spm_model_step_waits(void* handle, int cls) { return model_of(handle)->step_waits(cls); }

}  // extern "C"
