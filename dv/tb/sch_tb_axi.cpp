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
  int pace_on = 0;  // mean clocks of a run that may offer read data, 0 for none
  int pace_off = 0;

  // read pacing
  bool pace_offering = false;
  int pace_left = 0;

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

  // first addresses since the last reset, -1 for none
  int64_t first_aw = -1;
  int64_t first_ar = -1;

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

// A run of RVALID offers or pauses lasts from half to one and a half times
// its mean, drawn afresh at each change.
int pace_length(int mean) {
  const int spread = mean / 2;
  return mean - spread + rng().below(2 * spread + 1);
}

// Steps the read pacing by one clock and returns whether a new beat may be
// offered. A beat already offered stays through a pause, as AXI requires.
bool pace_read(Slave& s) {
  if (s.pace_on <= 0) return true;
  if (s.pace_left <= 0) {
    s.pace_offering = !s.pace_offering;
    s.pace_left = pace_length(s.pace_offering ? s.pace_on : std::max(1, s.pace_off));
  }
  --s.pace_left;
  return s.pace_offering;
}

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

// =============================================================================
// Slice-row order of encoder writes and decoder reads
// =============================================================================

constexpr uint64_t kOpen = ~0ull;

// A DEC_WAIT poll samples the bit a few clocks away from the edge it names.
constexpr uint64_t kPollSlack = 4;

// The datasheet names the row's completion as the end of a wait but gives no
// latency, so the testbench allows this many clocks to the decoder's entry.
constexpr uint64_t kWaitEndLimit = 32;

struct Hold {
  int row = 0;
  uint64_t start = 0;
  uint64_t complete = kOpen;
  bool waited = false;
  uint64_t first_seen = 0;
  uint64_t entry = 0;
};

struct Entry {
  int row;
  uint64_t at;
};

struct WaitSeen {
  uint64_t low;
  uint64_t high;
};

struct RowMonitor {
  bool on = false;
  uint64_t since = 0;
  uint32_t base = 0;
  uint32_t row_bytes = 0;
  int rows = 0;
  uint32_t write_first = 0;  // bytes of a row that one frame writes
  uint32_t write_size = 0;

  std::vector<std::vector<bool>> written;
  std::vector<uint32_t> written_count;
  std::vector<int> writes_open;
  std::vector<int> reads_open;
  std::vector<int> hold;  // index of the row's open hold, -1 for none
  std::vector<uint64_t> last_start;
  std::vector<uint64_t> entered;
  int current[2] = {-1, -1};  // the decoder's two latest rows, newest first

  std::vector<Hold> holds;
  std::vector<Entry> entries;
  std::vector<WaitSeen> waits;
};

RowMonitor& row_monitor() {
  static RowMonitor instance;
  return instance;
}

// Rows that a byte range touches, or false when it lies outside the frame
bool row_range(uint32_t address, uint32_t bytes, int& first, int& last) {
  const RowMonitor& m = row_monitor();
  const uint32_t offset = address - m.base;
  const uint64_t frame = uint64_t(m.row_bytes) * uint64_t(m.rows);
  if (!m.on || offset >= frame) return false;
  first = int(offset / m.row_bytes);
  last = int(std::min<uint64_t>(uint64_t(offset) + bytes - 1, frame - 1) / m.row_bytes);
  return true;
}

void rows_write_address(uint32_t address, uint32_t bytes, uint64_t now) {
  RowMonitor& m = row_monitor();
  int first = 0;
  int last = 0;
  if (!row_range(address, bytes, first, last)) return;
  for (int row = first; row <= last; ++row) {
    ++m.writes_open[row];
    if (m.hold[row] >= 0) continue;
    count(kCheckAxi);
    if (m.reads_open[row] > 0)
      fail("slice row %d: the encoder starts it with a write at 0x%08x while %d decoder reads "
           "of the row are open", row, address, m.reads_open[row]);
    m.hold[row] = int(m.holds.size());
    m.holds.push_back({row, now});
    m.last_start[row] = now;
  }
}

void rows_write_data(uint32_t address, int strobe) {
  RowMonitor& m = row_monitor();
  if (!m.on) return;
  for (uint32_t byte = 0; byte < kBeatBytes; ++byte) {
    if (!(strobe >> byte & 1)) continue;
    const uint32_t offset = address + byte - m.base;
    if (offset >= m.row_bytes * uint32_t(m.rows)) continue;
    const int row = int(offset / m.row_bytes);
    const uint32_t in_row = offset % m.row_bytes - m.write_first;
    if (in_row >= m.write_size || m.written[row][in_row]) continue;
    m.written[row][in_row] = true;
    ++m.written_count[row];
  }
}

// A row completes with the response that leaves every byte of its frame
// written and acknowledged.
void rows_write_response(uint32_t address, uint32_t bytes, uint64_t now) {
  RowMonitor& m = row_monitor();
  int first = 0;
  int last = 0;
  if (!row_range(address, bytes, first, last)) return;
  for (int row = first; row <= last; ++row) {
    if (m.writes_open[row] > 0) --m.writes_open[row];
    if (m.hold[row] < 0 || m.writes_open[row] > 0 || m.written_count[row] < m.write_size) continue;
    m.holds[size_t(m.hold[row])].complete = now;
    m.hold[row] = -1;
    m.written[row].assign(m.write_size, false);
    m.written_count[row] = 0;
  }
}

// A read of a held row breaks the order whichever side started first. A
// read of a row the decoder is already in breaks it when the encoder has
// started the row since the decoder entered.
void rows_read_address(uint32_t address, uint32_t bytes, uint64_t now) {
  RowMonitor& m = row_monitor();
  int first = 0;
  int last = 0;
  if (!row_range(address, bytes, first, last)) return;
  for (int row = first; row <= last; ++row) {
    ++m.reads_open[row];
    count(kCheckAxi);
    if (m.hold[row] >= 0)
      fail("slice row %d: decoder read at 0x%08x while the encoder has held the row since "
           "cycle %llu", row, address,
           static_cast<unsigned long long>(m.holds[size_t(m.hold[row])].start));
    if (row == m.current[1]) std::swap(m.current[0], m.current[1]);
    if (row != m.current[0]) {
      m.entries.push_back({row, now});
      m.entered[row] = now;
      m.current[1] = m.current[0];
      m.current[0] = row;
    } else if (m.last_start[row] > m.entered[row]) {
      fail("slice row %d: decoder read at 0x%08x in a row it entered at cycle %llu, which the "
           "encoder started at cycle %llu", row, address,
           static_cast<unsigned long long>(m.entered[row]),
           static_cast<unsigned long long>(m.last_start[row]));
    }
  }
}

void rows_read_done(uint32_t address, uint32_t bytes) {
  RowMonitor& m = row_monitor();
  int first = 0;
  int last = 0;
  if (!row_range(address, bytes, first, last)) return;
  for (int row = first; row <= last; ++row)
    if (m.reads_open[row] > 0) --m.reads_open[row];
}

// A DEC_WAIT seen is put down to the first held row whose completion the
// decoder waited for: a hold that overlaps the poll, and whose row the
// decoder entered after it completed, with no other row entered after the
// poll and before that entry.
bool attribute_wait(const WaitSeen& wait) {
  RowMonitor& m = row_monitor();
  const uint64_t low = wait.low > kPollSlack ? wait.low - kPollSlack : 0;
  const uint64_t high = wait.high + kPollSlack;
  for (Hold& hold : m.holds) {
    if (hold.start > high || (hold.complete != kOpen && hold.complete < low)) continue;
    const Entry* entry = nullptr;
    for (const Entry& candidate : m.entries)
      if (candidate.row == hold.row && candidate.at >= hold.start) {
        entry = &candidate;
        break;
      }
    if (!entry || hold.complete == kOpen || entry->at < hold.complete) continue;
    bool other = false;
    for (const Entry& between : m.entries)
      if (between.at > wait.high && between.at < entry->at && between.row != hold.row) other = true;
    if (other) continue;
    if (!hold.waited || wait.low < hold.first_seen) hold.first_seen = wait.low;
    hold.waited = true;
    hold.entry = entry->at;
    return true;
  }
  return false;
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
  s.first_aw = s.first_ar = -1;
  s.pace_offering = false;
  s.pace_left = 0;
  row_monitor().on = false;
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
      if (s.first_aw < 0) s.first_aw = burst.address;
      ++s.writes_open;
      ++s.aw_count;
      s.most_writes = std::max(s.most_writes, s.writes_open);
      check_address("AW", aw_id, kWriteId, burst.address, aw_length, aw_size, aw_burst,
                    s.writes_open);
      const uint32_t bytes = uint32_t(aw_length + 1) * kBeatBytes;
      rows_write_address(burst.address, bytes, now);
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
      rows_write_data(base, w_strobe);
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
      const Burst& done = s.responses.front();
      rows_write_response(done.address, uint32_t(done.length + 1) * kBeatBytes, now);
      if (done.response != kOkay) ++s.b_errors;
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
      if (s.first_ar < 0) s.first_ar = burst.address;
      ++s.reads_open;
      ++s.ar_count;
      s.most_reads = std::max(s.most_reads, s.reads_open);
      check_address("AR", ar_id, kReadId, burst.address, ar_length, ar_size, ar_burst,
                    s.reads_open);
      const uint32_t bytes = uint32_t(ar_length + 1) * kBeatBytes;
      rows_read_address(burst.address, bytes, now);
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
        rows_read_done(burst.address, uint32_t(burst.length + 1) * kBeatBytes);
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
    const bool may_offer = pace_read(s);
    if (!s.r_valid && may_offer && !s.reads.empty() && s.reads.front().ready <= now + 1 &&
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

// Offers read data in runs of about on clocks with pauses of about off
// clocks between them. On 0 offers it whenever it is due.
extern "C" void tb_axi_read_pacing(int on, int off) {
  Slave& s = slave();
  s.pace_on = std::max(0, on);
  s.pace_off = std::max(0, off);
  s.pace_offering = false;
  s.pace_left = 0;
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

// Address of the first write (which 0) or read (which 1) burst since the
// last reset. Returns 0 when no such burst has been taken.
extern "C" int tb_axi_first(int which, int* address) {
  const int64_t first = which == 0 ? slave().first_aw : slave().first_ar;
  *address = first < 0 ? 0 : int(uint32_t(first));
  return first < 0 ? 0 : 1;
}

extern "C" int tb_cycle() { return int(cycle_count); }

// =============================================================================
// Slice-row monitor
// =============================================================================

// Starts watching the order of writes and reads per slice row of the working
// configuration, with the rows that its frames write, or stops with on 0.
// The decoder's rows are told apart by their order, which needs three rows.
extern "C" void tb_rows_watch(int on) {
  RowMonitor& m = row_monitor();
  m = RowMonitor();
  if (!on) return;
  const SchConfig& cfg = working_config();
  const int spr = sch_spr(cfg);
  const uint32_t slice_bytes = uint32_t(sch_slice_bytes(cfg));
  m.rows = sch_sr(cfg);
  if (m.rows < 3) {
    fail("the slice-row monitor needs three slice rows or more, %s has %d", describe(cfg).c_str(),
         m.rows);
    return;
  }
  m.on = true;
  m.since = cycle_count;
  m.base = cfg.fm_base;
  m.row_bytes = uint32_t(spr) * slice_bytes;
  m.write_first = cfg.partial ? uint32_t(cfg.win_col0) * slice_bytes : 0;
  m.write_size = cfg.partial ? uint32_t(cfg.win_col1 - cfg.win_col0 + 1) * slice_bytes : m.row_bytes;
  m.written.assign(size_t(m.rows), std::vector<bool>(m.write_size, false));
  m.written_count.assign(size_t(m.rows), 0);
  m.writes_open.assign(size_t(m.rows), 0);
  m.reads_open.assign(size_t(m.rows), 0);
  m.hold.assign(size_t(m.rows), -1);
  m.last_start.assign(size_t(m.rows), 0);
  m.entered.assign(size_t(m.rows), 0);
}

// DEC_WAIT was set at some clock after low and read set at high.
extern "C" void tb_rows_wait(int low, int high) {
  row_monitor().waits.push_back({uint64_t(unsigned(low)), uint64_t(unsigned(high))});
}

// Puts every DEC_WAIT seen down to a held row, checks that each wait ended
// with its row's completion, and that every output frame that stalled had a
// DEC_WAIT in it or since the frame before. Returns the rows waited at.
extern "C" int tb_rows_check() {
  RowMonitor& m = row_monitor();
  if (!m.on) {
    fail("the slice-row monitor is not watching");
    return 0;
  }
  for (const WaitSeen& wait : m.waits) {
    count(kCheckAxi);
    if (!attribute_wait(wait))
      fail("DEC_WAIT set between cycles %llu and %llu, when the decoder's next row was not one "
           "that the encoder held", static_cast<unsigned long long>(wait.low),
           static_cast<unsigned long long>(wait.high));
  }

  int waited = 0;
  for (const Hold& hold : m.holds) {
    if (!hold.waited) continue;
    ++waited;
    const uint64_t late = hold.entry - hold.complete;
    note("slice row %d: held from cycle %llu to %llu, DEC_WAIT seen from cycle %llu, decoder "
         "entered at cycle %llu, %llu clocks after the row completed and %llu after the first "
         "DEC_WAIT", hold.row, static_cast<unsigned long long>(hold.start),
         static_cast<unsigned long long>(hold.complete),
         static_cast<unsigned long long>(hold.first_seen),
         static_cast<unsigned long long>(hold.entry), static_cast<unsigned long long>(late),
         static_cast<unsigned long long>(hold.entry - hold.first_seen));
    count(kCheckAxi);
    if (late > kWaitEndLimit)
      fail("slice row %d: the decoder entered it %llu clocks after it completed, more than %llu",
           hold.row, static_cast<unsigned long long>(late),
           static_cast<unsigned long long>(kWaitEndLimit));
  }

  uint64_t previous = m.since;
  for (const PanelFrame& frame : panel_log()) {
    if (frame.first < m.since) continue;
    count(kCheckStream);
    if (frame.starved > 0) {
      bool seen = false;
      for (const WaitSeen& wait : m.waits)
        if (wait.high >= previous && wait.low <= frame.last) seen = true;
      if (!seen)
        fail("output frame from cycle %llu to %llu missed %llu clocks with no DEC_WAIT in it or "
             "since the frame before", static_cast<unsigned long long>(frame.first),
             static_cast<unsigned long long>(frame.last),
             static_cast<unsigned long long>(frame.starved));
    }
    previous = frame.last;
  }
  note("slice-row monitor: %zu rows started by the encoder, %zu rows entered by the decoder, "
       "%zu DEC_WAIT polls seen set, %d rows waited at",
       m.holds.size(), m.entries.size(), m.waits.size(), waited);
  return waited;
}
