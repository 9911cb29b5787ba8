// DmaModel: see dma_model.h.
#include "dma_model.h"

#include <sstream>

namespace dl_model {

namespace {
constexpr uint32_t kSpmBase = 0x10000000u;
constexpr uint32_t kFabricBase = 0x80000000u;
const char* const kStatusName[DmaModel::kNumStatus] = {"NONE", "OK", "READ_ERROR",
                                                       "WRITE_ERROR", "ABORTED"};

std::string entry_name(int status, bool region) {
  std::string s = kStatusName[status];
  return region ? s + "+REGION" : s;
}

std::string mask_names(int mask) {
  std::string s;
  for (int i = 0; i < 2 * DmaModel::kNumStatus; i++) {
    if (mask & (1 << i)) {
      s += s.empty() ? "" : "|";
      s += entry_name(i / 2, (i & 1) != 0);
    }
  }
  return s.empty() ? "none" : s;
}
}  // namespace

DmaModel::DmaModel(int channels, uint32_t spm_bytes, uint32_t fabric_seed, uint32_t beat_bytes,
                   uint32_t fabric_upper)
    : channels_(channels),
      spm_bytes_(spm_bytes),
      beat_bytes_(beat_bytes),
      fabric_upper_(fabric_upper),
      fabric_(fabric_seed),
      spm_(spm_bytes, 0),
      spm_known_(spm_bytes, false),
      chan_(channels) {}

void DmaModel::spm_init(uint32_t word, uint32_t data) {
  for (uint32_t b = 0; b < 4; b++) {
    uint32_t i = (word * 4 + b) % spm_bytes_;
    spm_[i] = static_cast<uint8_t>(data >> (8 * b));
    spm_known_[i] = true;
  }
}

void DmaModel::add_error(int space, uint64_t lo, uint64_t hi, bool on_read, bool on_write) {
  const uint64_t beat = beat_bytes_;
  auto widen = [](uint64_t* a, uint64_t* b, uint64_t unit) {
    *a &= ~(unit - 1);
    *b = (*b + unit - 1) & ~(unit - 1);
  };
  if (space == kFabric) {
    // every beat address in [lo, hi) errs: a beat is touched when any of its bytes is
    widen(&lo, &hi, beat);
    regions_.push_back(Region{space, lo, hi, on_read, on_write});
  } else {
    if (on_read) {
      uint64_t a = lo;
      uint64_t b = hi;
      widen(&a, &b, beat);
      regions_.push_back(Region{space, a, b, true, false});
    }
    if (on_write) {
      uint64_t a = lo;
      uint64_t b = hi;
      widen(&a, &b, 4);
      regions_.push_back(Region{space, a, b, false, true});
    }
  }
  for (auto& q : chan_) {
    for (Pending& p : q) {
      if (p.cut) continue;
      Pending now = p;
      predict(&now);
      if (now.mask != entry_bit(kOk, false)) {
        p.mask |= now.mask;
        p.pure_region = p.pure_region && now.pure_region;
      }
    }
  }
}

DmaModel::Space DmaModel::space_of(uint32_t addr) const {
  if (addr >= kFabricBase) return kFabric;
  if (addr >= kSpmBase && addr - kSpmBase < spm_bytes_) return kSpm;
  return kHole;
}

uint64_t DmaModel::fabric_addr(uint32_t addr) const {
  return (static_cast<uint64_t>(fabric_upper_) << 31) | (addr & 0x7FFFFFFFu);
}

bool DmaModel::touches(int space, uint64_t lo, uint64_t hi, bool write) const {
  for (const Region& r : regions_) {
    if (r.space != space || !(write ? r.on_write : r.on_read)) continue;
    if (lo < r.hi && r.lo < hi) return true;
  }
  return false;
}

// Error responses on one row, len bytes from start, read (write = false) or written. The row
// is legal (row_legal), so both ends lie in one region.
bool DmaModel::row_touches(uint32_t start, uint32_t len, bool write) const {
  if (space_of(start) == kFabric) {
    uint64_t a = fabric_addr(start);
    return touches(kFabric, a, a + len, write);
  }
  return touches(kSpm, start - kSpmBase, start - kSpmBase + len, write);
}

// First and last byte of a row in the region of the descriptor's kind (Descriptor, "Regions
// and direction").
bool DmaModel::row_legal(Space kind, uint32_t start, uint32_t len) const {
  if (kind == kHole) return false;
  return space_of(start) == kind && space_of(start + len - 1) == kind;
}

void DmaModel::predict(Pending* p) const {
  const DmaDescriptor& d = p->d;
  Space src_kind = space_of(d.src);
  Space dst_kind = space_of(d.dst);
  bool rd = false;
  bool wr = false;
  bool illegal_src = false;
  uint32_t r = 0;
  for (; r < d.rows; r++) {
    uint32_t s = d.src + r * d.src_stride;
    uint32_t t = d.dst + r * d.dst_stride;
    if (!row_legal(src_kind, s, d.len)) {
      illegal_src = true;
      break;
    }
    if (!row_legal(dst_kind, t, d.len)) break;
    rd = rd || row_touches(s, d.len, false);
    wr = wr || row_touches(t, d.len, true);
  }
  p->legal_rows = static_cast<int>(r);
  bool illegal = r < d.rows;
  p->pure_region = illegal && !rd && !wr;
  // The first event wins: error responses of earlier rows race the row generator's check.
  int mask = 0;
  if (rd) mask |= entry_bit(kReadError, false);
  if (wr) mask |= entry_bit(kWriteError, false);
  if (illegal) mask |= entry_bit(illegal_src ? kReadError : kWriteError, true);
  p->mask = mask ? mask : entry_bit(kOk, false);
}

int DmaModel::push(int channel, const DmaDescriptor& d) {
  Pending p;
  p.number = next_number_++;
  p.d = d;
  p.abort_set = 0;
  p.cut = false;
  predict(&p);
  chan_[channel].push_back(p);
  return p.number;
}

void DmaModel::abort(int channel) {
  abort_gen_++;
  for (Pending& p : chan_[channel]) {
    p.mask |= entry_bit(kAborted, false);
    if (p.abort_set == 0) p.abort_set = abort_gen_;
  }
}

uint8_t DmaModel::read_byte(uint32_t addr) const {
  if (space_of(addr) == kFabric) return fabric_.read(fabric_addr(addr));
  return spm_[(addr - kSpmBase) % spm_bytes_];
}

void DmaModel::write_byte(uint32_t addr, uint8_t value) {
  if (space_of(addr) == kFabric) {
    fabric_.write(fabric_addr(addr), value);
  } else if (space_of(addr) == kSpm) {
    spm_[addr - kSpmBase] = value;
    spm_known_[addr - kSpmBase] = true;
  }
}

void DmaModel::forget_byte(uint32_t addr) {
  if (space_of(addr) == kFabric) {
    fabric_.forget(fabric_addr(addr));
  } else if (space_of(addr) == kSpm) {
    spm_known_[addr - kSpmBase] = false;
  }
}

bool DmaModel::known_byte(uint32_t addr) const {
  if (space_of(addr) == kFabric) return fabric_.known(fabric_addr(addr));
  if (space_of(addr) == kSpm) return spm_known_[addr - kSpmBase];
  return false;
}

void DmaModel::apply(const DmaDescriptor& d, uint32_t ok_rows, uint32_t forget_rows) {
  for (uint32_t r = 0; r < forget_rows && r < d.rows; r++) {
    uint32_t s = d.src + r * d.src_stride;
    uint32_t t = d.dst + r * d.dst_stride;
    for (uint32_t i = 0; i < d.len; i++) {
      if (r < ok_rows && known_byte(s + i)) {
        write_byte(t + i, read_byte(s + i));
      } else {
        forget_byte(t + i);
      }
    }
  }
}

std::string DmaModel::complete(int channel, int status, bool region) {
  std::ostringstream msg;
  if (chan_[channel].empty()) {
    msg << "channel " << channel << ": a completion entry (status " << status
        << ") with no descriptor pending";
    return msg.str();
  }
  Pending p = chan_[channel].front();
  chan_[channel].pop_front();
  if (status <= kNone || status >= kNumStatus) {
    apply(p.d, 0, p.d.rows);
    msg << "channel " << channel << " descriptor " << p.number << ": status code " << status
        << " is none of OK, READ_ERROR, WRITE_ERROR, ABORTED";
    return msg.str();
  }
  counts_[status]++;
  bool allowed = (p.mask & entry_bit(status, region)) != 0;
  if (status == kOk) {
    apply(p.d, p.d.rows, p.d.rows);
  } else if (allowed && region && p.pure_region && p.abort_set == 0) {
    // rows before the illegal row in full, nothing of it or after it (an abort during the
    // rows before it may have stopped them)
    apply(p.d, static_cast<uint32_t>(p.legal_rows), static_cast<uint32_t>(p.legal_rows));
  } else {
    apply(p.d, 0, p.d.rows);
  }
  // An abort cuts the channel's queue: once one descriptor of the abort ended ABORTED, every
  // later descriptor that was pending at the abort ends ABORTED too.
  if (status == kAborted && p.abort_set != 0) {
    for (Pending& q : chan_[channel]) {
      if (q.abort_set == p.abort_set) {
        q.mask = entry_bit(kAborted, false);
        q.cut = true;
      }
    }
  }
  if (!allowed) {
    msg << "channel " << channel << " descriptor " << p.number << ": "
        << entry_name(status, region) << ", expected " << mask_names(p.mask) << " (src 0x"
        << std::hex << p.d.src << " dst 0x" << p.d.dst << std::dec << " len " << p.d.len
        << " rows " << p.d.rows << ")";
    return msg.str();
  }
  return "";
}

void DmaModel::reset() {
  for (auto& q : chan_) {
    for (const Pending& p : q) apply(p.d, 0, p.d.rows);
    q.clear();
  }
}

int DmaModel::expected_mask(int channel, int index) const {
  if (index < 0 || index >= pending(channel)) return 0;
  return chan_[channel][index].mask;
}

bool DmaModel::fabric_byte(uint64_t axi_addr, uint8_t* value) const {
  *value = fabric_.read(axi_addr);
  return fabric_.known(axi_addr);
}

bool DmaModel::spm_byte(uint32_t offset, uint8_t* value) const {
  offset %= spm_bytes_;
  *value = spm_[offset];
  return spm_known_[offset];
}

std::string DmaModel::describe(int channel, int index) const {
  std::ostringstream s;
  if (index < 0 || index >= pending(channel)) return "none";
  const Pending& p = chan_[channel][index];
  s << "#" << p.number << " src 0x" << std::hex << p.d.src << " dst 0x" << p.d.dst << std::dec
    << " len " << p.d.len << " rows " << p.d.rows << " strides " << p.d.src_stride << "/"
    << p.d.dst_stride << " expect " << mask_names(p.mask);
  return s.str();
}

}  // namespace dl_model
