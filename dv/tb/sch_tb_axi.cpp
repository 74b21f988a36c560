// =============================================================================
// sch_tb_axi.cpp : frame memory as an AXI4 slave with rule checks
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "sch_tb.h"
#include "svdpi.h"

namespace tb {

// =============================================================================
// Memory
// =============================================================================

std::vector<uint8_t>& Memory::page(uint32_t address) {
  const uint32_t number = address >> 12;
  auto found = pages_.find(number);
  if (found != pages_.end()) return found->second;
  std::vector<uint8_t>& fresh = pages_[number];
  fresh.resize(4096);
  for (uint32_t offset = 0; offset < 4096; offset += 8) {
    const uint64_t word = hash((uint64_t(number) << 12 | offset) ^ 0xA5A5F00Dull);
    for (int byte = 0; byte < 8; ++byte) fresh[offset + byte] = uint8_t(word >> (8 * byte));
  }
  return fresh;
}

uint8_t Memory::read(uint32_t address) { return page(address)[address & 0xFFF]; }

void Memory::write(uint32_t address, uint8_t value) { page(address)[address & 0xFFF] = value; }

std::vector<uint8_t> Memory::snapshot(uint32_t base, size_t size) {
  std::vector<uint8_t> out(size);
  for (size_t index = 0; index < size; ++index) out[index] = read(uint32_t(base + index));
  return out;
}

void Memory::load(uint32_t base, const std::vector<uint8_t>& data) {
  for (size_t index = 0; index < data.size(); ++index) write(uint32_t(base + index), data[index]);
}

Memory& memory() {
  static Memory instance;
  return instance;
}

// =============================================================================
// Slave state
// =============================================================================

namespace {

constexpr int kOkay = 0;
constexpr int kBeatBytes = 16;
constexpr int kMaxOutstanding = 8;
constexpr int kWriteId = 0;
constexpr int kReadId = 1;

struct Burst {
  uint32_t address = 0;
  int length = 0;  // beats minus one
  int beat = 0;
  uint64_t ready = 0;
  int response = kOkay;
};

struct Span {
  uint32_t start;
  uint32_t size;
  bool holds(uint32_t address, uint32_t bytes) const {
    const uint32_t offset = address - start;
    return offset < size && bytes <= size - offset;
  }
};

struct Slave {
  // settings
  int latency = 40;
  int extra_write = 0;
  int extra_read = 0;
  int ready_gap = 0;
  int valid_gap = 0;

  // channels
  std::deque<Burst> writes;     // address taken, data open
  std::deque<Burst> responses;  // data complete, response open
  std::deque<Burst> reads;      // address taken, data open
  int writes_open = 0;
  int reads_open = 0;
  uint64_t last_response = 0;
  uint64_t last_read = 0;

  // outputs as driven in the current cycle
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  int b_response = kOkay;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_data[4] = {0, 0, 0, 0};
  int r_response = kOkay;
  bool r_last = false;

  // error injection
  std::deque<int> write_errors;
  std::map<uint32_t, int> poisoned;

  // what may be touched
  std::vector<Span> write_spans;
  std::vector<Span> read_spans;
  bool check_reads = false;

  // statistics
  uint64_t aw_count = 0;
  uint64_t ar_count = 0;
  uint64_t w_beats = 0;
  uint64_t r_beats = 0;
  uint64_t b_errors = 0;
  uint64_t r_errors = 0;
  int most_writes = 0;
  int most_reads = 0;
};

Slave& slave() {
  static Slave instance;
  return instance;
}

uint64_t cycle_count = 0;

bool in_spans(const std::vector<Span>& spans, uint32_t address, uint32_t bytes) {
  for (const Span& span : spans)
    if (span.holds(address, bytes)) return true;
  return false;
}

// =============================================================================
// Address checks
// =============================================================================

void check_address(const char* channel, int id, int want_id, uint32_t address, int length,
                   int size, int burst, int open) {
  count(kCheckAxi);
  if (id != want_id) fail("AXI %s: ID %d, expected %d", channel, id, want_id);
  if (burst != 1) fail("AXI %s: burst type %d is not INCR", channel, burst);
  if (size != 4) fail("AXI %s: size %d is not 16 bytes", channel, size);
  if (length > 15) fail("AXI %s: length %d beats exceeds 16", channel, length + 1);
  if (address % kBeatBytes != 0) fail("AXI %s: address 0x%08x not 16-byte aligned", channel, address);
  if ((address & 0xFFF) + uint32_t(length + 1) * kBeatBytes > 0x1000)
    fail("AXI %s: burst at 0x%08x of %d beats crosses 4 KB", channel, address, length + 1);
  if (open > kMaxOutstanding)
    fail("AXI %s: %d bursts outstanding, at most %d allowed", channel, open, kMaxOutstanding);
}

void read_beat_data(uint32_t address, uint32_t data[4], int& response) {
  Slave& s = slave();
  auto poison = s.poisoned.find(address);
  response = poison == s.poisoned.end() ? kOkay : poison->second;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) {
      const uint32_t at = address + uint32_t(4 * word + byte);
      const uint8_t data_byte =
          response == kOkay ? memory().read(at) : uint8_t(hash(at ^ 0xBADBADull));
      value |= uint32_t(data_byte) << (8 * byte);
    }
    data[word] = value;
  }
}

}  // namespace

uint64_t cycle() { return cycle_count; }

void reset_axi() {
  Slave& s = slave();
  s.writes.clear();
  s.responses.clear();
  s.reads.clear();
  s.writes_open = 0;
  s.reads_open = 0;
  s.aw_ready = s.w_ready = s.b_valid = s.ar_ready = s.r_valid = s.r_last = false;
  s.last_response = s.last_read = 0;
}

// Memory as the decoder sees it, with poisoned beats replaced
std::vector<uint8_t> memory_as_read(uint32_t base, size_t size) {
  std::vector<uint8_t> out = memory().snapshot(base, size);
  for (const auto& poison : slave().poisoned)
    for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
      const uint32_t offset = poison.first + byte - base;
      if (offset < size) out[offset] = uint8_t(hash((poison.first + byte) ^ 0xBADBADull));
    }
  return out;
}

void allow_writes(uint32_t start, uint32_t size) { slave().write_spans.push_back({start, size}); }

void allow_reads(uint32_t start, uint32_t size) {
  slave().read_spans.push_back({start, size});
  slave().check_reads = true;
}

void clear_allowed_reads() { slave().read_spans.clear(); }

}  // namespace tb

using namespace tb;

// =============================================================================
// Clock tick
// =============================================================================

extern "C" void tb_axi_tick(svBit reset, svBit aw_valid, int aw_id, int aw_address, int aw_length,
                            int aw_size, int aw_burst, svBit w_valid, const svBitVecVal* w_data,
                            int w_strobe, svBit w_last, svBit b_ready, svBit ar_valid, int ar_id,
                            int ar_address, int ar_length, int ar_size, int ar_burst, svBit r_ready,
                            svBit* aw_ready, svBit* w_ready, svBit* b_valid, int* b_id, int* b_resp,
                            svBit* ar_ready, svBit* r_valid, int* r_id, svBitVecVal* r_data,
                            int* r_resp, svBit* r_last) {
  Slave& s = slave();
  ++cycle_count;
  const uint64_t now = cycle_count;

  if (reset) {
    reset_axi();
  } else {
    // Write address
    if (aw_valid && s.aw_ready) {
      Burst burst;
      burst.address = uint32_t(aw_address);
      burst.length = aw_length;
      s.writes.push_back(burst);
      ++s.writes_open;
      ++s.aw_count;
      s.most_writes = std::max(s.most_writes, s.writes_open);
      check_address("AW", aw_id, kWriteId, burst.address, aw_length, aw_size, aw_burst,
                    s.writes_open);
      const uint32_t bytes = uint32_t(aw_length + 1) * kBeatBytes;
      if (!in_spans(s.write_spans, burst.address, bytes))
        fail("AXI AW: burst at 0x%08x of %u bytes lies outside every slice region the "
             "encoder may write", burst.address, bytes);
    }

    // Write data
    if (w_valid && s.writes.empty()) fail("AXI W: beat offered before its address was accepted");
    if (w_valid && s.w_ready && !s.writes.empty()) {
      Burst& burst = s.writes.front();
      const uint32_t base = burst.address + uint32_t(burst.beat) * kBeatBytes;
      for (int byte = 0; byte < kBeatBytes; ++byte)
        if (w_strobe >> byte & 1)
          memory().write(base + uint32_t(byte), uint8_t(w_data[byte / 4] >> (8 * (byte % 4))));
      ++s.w_beats;
      count(kCheckAxi);
      const bool last = burst.beat == burst.length;
      if (bool(w_last) != last)
        fail("AXI W: WLAST %d on beat %d of a %d-beat burst at 0x%08x", int(w_last), burst.beat,
             burst.length + 1, burst.address);
      ++burst.beat;
      if (last) {
        burst.response = kOkay;
        if (!s.write_errors.empty()) {
          burst.response = s.write_errors.front();
          s.write_errors.pop_front();
        }
        const int extra = s.extra_write > 0 ? rng().below(s.extra_write + 1) : 0;
        burst.ready = std::max(s.last_response, now + uint64_t(s.latency + extra));
        s.last_response = burst.ready;
        s.responses.push_back(burst);
        s.writes.pop_front();
      }
    }

    // Write response
    if (s.b_valid && b_ready) {
      if (s.responses.front().response != kOkay) ++s.b_errors;
      s.responses.pop_front();
      --s.writes_open;
      s.b_valid = false;
    }

    // Read address
    if (ar_valid && s.ar_ready) {
      Burst burst;
      burst.address = uint32_t(ar_address);
      burst.length = ar_length;
      const int extra = s.extra_read > 0 ? rng().below(s.extra_read + 1) : 0;
      burst.ready = std::max(s.last_read, now + uint64_t(s.latency + extra));
      s.last_read = burst.ready;
      s.reads.push_back(burst);
      ++s.reads_open;
      ++s.ar_count;
      s.most_reads = std::max(s.most_reads, s.reads_open);
      check_address("AR", ar_id, kReadId, burst.address, ar_length, ar_size, ar_burst,
                    s.reads_open);
      const uint32_t bytes = uint32_t(ar_length + 1) * kBeatBytes;
      if (s.check_reads && !in_spans(s.read_spans, burst.address, bytes))
        fail("AXI AR: burst at 0x%08x of %u bytes lies outside the slice regions of every "
             "expected decoded frame", burst.address, bytes);
    }

    // Read data
    if (s.r_valid && r_ready) {
      Burst& burst = s.reads.front();
      ++s.r_beats;
      if (s.r_response != kOkay) ++s.r_errors;
      ++burst.beat;
      if (burst.beat > burst.length) {
        s.reads.pop_front();
        --s.reads_open;
      }
      s.r_valid = false;
    }
  }

  // Next outputs
  if (reset) {
    s.aw_ready = s.w_ready = s.ar_ready = false;
  } else {
    s.aw_ready = !rng().percent(s.ready_gap);
    s.w_ready = !rng().percent(s.ready_gap);
    s.ar_ready = !rng().percent(s.ready_gap);
    if (!s.b_valid && !s.responses.empty() && s.responses.front().ready <= now + 1 &&
        !rng().percent(s.valid_gap)) {
      s.b_valid = true;
      s.b_response = s.responses.front().response;
    }
    if (!s.r_valid && !s.reads.empty() && s.reads.front().ready <= now + 1 &&
        !rng().percent(s.valid_gap)) {
      const Burst& burst = s.reads.front();
      read_beat_data(burst.address + uint32_t(burst.beat) * kBeatBytes, s.r_data, s.r_response);
      s.r_last = burst.beat == burst.length;
      s.r_valid = true;
    }
  }

  *aw_ready = s.aw_ready;
  *w_ready = s.w_ready;
  *b_valid = s.b_valid;
  *b_id = kWriteId;
  *b_resp = s.b_valid ? s.b_response : kOkay;
  *ar_ready = s.ar_ready;
  *r_valid = s.r_valid;
  *r_id = kReadId;
  for (int word = 0; word < 4; ++word) r_data[word] = s.r_valid ? s.r_data[word] : 0;
  *r_resp = s.r_valid ? s.r_response : kOkay;
  *r_last = s.r_valid && s.r_last;
}

// =============================================================================
// Settings and statistics
// =============================================================================

extern "C" void tb_axi_timing(int latency, int extra_write, int extra_read, int ready_gap,
                              int valid_gap) {
  Slave& s = slave();
  s.latency = std::max(1, latency);
  s.extra_write = extra_write;
  s.extra_read = extra_read;
  s.ready_gap = ready_gap;
  s.valid_gap = valid_gap;
}

// The next count write responses carry response (2 SLVERR, 3 DECERR).
extern "C" void tb_axi_write_errors(int amount, int response) {
  for (int index = 0; index < amount; ++index) slave().write_errors.push_back(response);
}

// Every read beat of the 16 bytes at address returns response and junk data.
extern "C" void tb_axi_poison(int address, int response) {
  if (response == kOkay)
    slave().poisoned.erase(uint32_t(address) & ~15u);
  else
    slave().poisoned[uint32_t(address) & ~15u] = response;
}

extern "C" void tb_axi_unpoison_all() { slave().poisoned.clear(); }

extern "C" void tb_axi_forget_writes() { slave().write_spans.clear(); }

// 0 AW, 1 AR, 2 W beats, 3 R beats, 4 error responses, 5 error read beats,
// 6 most writes open, 7 most reads open, 8 writes open, 9 reads open,
// 10 queued write errors not yet used
extern "C" int tb_axi_stat(int which) {
  const Slave& s = slave();
  switch (which) {
    case 0: return int(s.aw_count);
    case 1: return int(s.ar_count);
    case 2: return int(s.w_beats);
    case 3: return int(s.r_beats);
    case 4: return int(s.b_errors);
    case 5: return int(s.r_errors);
    case 6: return s.most_writes;
    case 7: return s.most_reads;
    case 8: return s.writes_open;
    case 9: return s.reads_open;
    case 10: return int(s.write_errors.size());
    default: return -1;
  }
}

extern "C" int tb_cycle() { return int(cycle_count); }
