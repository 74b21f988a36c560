// =============================================================================
// model_test.cpp : self-tests of the reference model
// =============================================================================

#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "sch_model.h"

namespace {

// =============================================================================
// Results
// =============================================================================

int passed = 0;
int failed = 0;
int known = 0;

// Counts one named check and prints the first few failing details. A
// known issue is reported but does not count as a failure.
class Check {
 public:
  explicit Check(std::string name, bool known_issue = false)
      : name_(std::move(name)), known_issue_(known_issue) {}

  ~Check() {
    if (errors_ == 0) {
      ++passed;
    } else if (known_issue_) {
      ++known;
      std::printf("KNOWN %s (%ld errors)\n", name_.c_str(), errors_);
    } else {
      ++failed;
      std::printf("FAIL %s (%ld errors)\n", name_.c_str(), errors_);
    }
  }

  bool expect(bool ok, const std::string& detail) {
    if (!ok) {
      if (errors_ < 5) std::printf("  %s: %s\n", name_.c_str(), detail.c_str());
      ++errors_;
    }
    return ok;
  }

  long errors() const { return errors_; }

 private:
  std::string name_;
  bool known_issue_;
  long errors_ = 0;
};

std::string text(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char* format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

// =============================================================================
// Independent reference pieces
// =============================================================================

struct Rate {
  int depth;
  int bpp;
};

const Rate kRates[3] = {{8, 6}, {8, 8}, {10, 10}};

void ref_ycocg(int r, int g, int b, int out[3]) {
  const int co = r - b;
  const int t = b + (co >> 1);
  const int cg = g - t;
  out[0] = t + (cg >> 1);
  out[1] = co;
  out[2] = cg;
}

void source_sample(uint32_t pixel, int depth, int out[3]) {
  const uint32_t mask = (1u << depth) - 1;
  ref_ycocg(int(pixel & mask), int((pixel >> 10) & mask),
            int((pixel >> 20) & mask), out);
}

void recon_sample(uint32_t word, int out[3]) {
  out[0] = int(word & 0x3FF);
  out[1] = int((word >> 10) & 0x7FF);
  out[2] = int((word >> 21) & 0x7FF);
  for (int c = 1; c < 3; ++c)
    if (out[c] >= 1024) out[c] -= 2048;
}

int midpoint_bits(const Rate& rate, int comp) {
  static const int table[3][3] = {{2, 1, 1}, {3, 1, 2}, {4, 1, 2}};
  const int row = rate.depth == 10 ? 2 : (rate.bpp == 6 ? 0 : 1);
  return table[row][comp];
}

int comp_width(int depth, int comp) { return comp == 0 ? depth : depth + 1; }

// Largest error of the error-bound table of the slice format
int error_bound(const BlockInfo& block, int comp, const Rate& rate) {
  const int qp = block.block_qp;
  const int s = comp == 0 ? qp / 2 : (qp + 1) / 2;
  switch (block.mode) {
    case SCH_MODE_FLAT: return 0;
    case SCH_MODE_DPCM:
    case SCH_MODE_BP: return s >= 1 ? 1 << (s - 1) : 0;
    case SCH_MODE_TRANSFORM: return 1 << (s + 1);
    default:
      return 1 << (comp_width(rate.depth, comp) - midpoint_bits(rate, comp) - 1);
  }
}

// Slot model written directly from the multiplexing section
struct RefSlots {
  std::vector<int> owner;
  std::vector<int> word;
  int used = 0;
  int max_fill[4] = {0, 0, 0, 0};
  bool short_of_bits = false;
};

RefSlots ref_slots(int ns, int depth, const std::vector<BlockInfo>& blocks) {
  RefSlots out;
  const int limit[4] = {20, 4 * (12 + depth), 4 * (12 + depth),
                        4 * (12 + depth)};
  int fill[4] = {0, 0, 0, 0};
  int count[4] = {0, 0, 0, 0};
  out.owner.assign(size_t(ns), -1);
  out.word.assign(size_t(ns), -1);
  int next = 0;
  for (const BlockInfo& block : blocks)
    for (int step = 0; step < 4; ++step) {
      const int first = step == 0 ? 0 : 1;
      for (int s = first; s < 4; ++s) {
        while (fill[s] < limit[s] && next < ns) {
          out.owner[size_t(next)] = s;
          out.word[size_t(next)] = count[s]++;
          ++next;
          fill[s] += 48;
        }
        if (fill[s] > out.max_fill[s]) out.max_fill[s] = fill[s];
      }
      for (int s = first; s < 4; ++s) {
        const int len = s == 0 ? block.header_bits : block.group_bits[s - 1][step];
        if (fill[s] < len) out.short_of_bits = true;
        fill[s] -= len;
      }
    }
  out.used = next;
  return out;
}

int bit_of(const std::vector<uint8_t>& mem, size_t base, size_t bit) {
  const size_t at = base + bit / 8;
  return at < mem.size() ? (mem[at] >> (bit % 8)) & 1 : 0;
}

// Substream bits rebuilt from the slots of one slice region
struct Substreams {
  std::vector<std::vector<uint8_t>> bits{4};
  size_t pos[4] = {0, 0, 0, 0};

  int read(int s) {
    return pos[s] < bits[size_t(s)].size() ? bits[size_t(s)][pos[s]++] : (++pos[s], 0);
  }

  uint32_t field(int s, int count) {
    uint32_t value = 0;
    for (int i = 0; i < count; ++i) value |= uint32_t(read(s)) << i;
    return value;
  }
};

Substreams gather(const std::vector<uint8_t>& mem, size_t base,
                  const RefSlots& slots) {
  Substreams out;
  for (size_t slot = 0; slot < slots.owner.size(); ++slot) {
    const int s = slots.owner[slot];
    if (s < 0) continue;
    for (int j = 0; j < 48; ++j)
      out.bits[size_t(s)].push_back(uint8_t(bit_of(mem, base, 48 * slot + size_t(j))));
  }
  return out;
}

// Slice decoder written separately from the model, straight from the
// format text, to check the model's decoder block by block.
struct RefBlock {
  int mode = 0;
  int param = 0;
  int qp = 0;
  int bits = 0;
  int rec[3][16] = {};
  int value[3][16] = {};
  int flag = 0;
  uint32_t map = 0;
};

// Cost cap of decision rule 3 for transform, DPCM and block prediction
int cap_bits(int depth, int bpp, int qp) {
  return qp <= depth - 2 ? 16 * (3 * depth + 2) : 48 * bpp;
}

int floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
  return int(q);
}

class RefDecoder {
 public:
  RefDecoder(const SchConfig& cfg, int width, const std::vector<uint8_t>& mem,
             size_t base)
      : cfg_(cfg), n_(cfg.depth), width_(width), mem_(mem), base_(base) {
    budget_ = cfg.slice_w * cfg.slice_h * cfg.bpp;
    ns_ = budget_ / 48;
    group_ = 4 * (8 + n_ + 4);
    tail_ = (20 + 47) + 3 * (group_ + 47) + 47;
    for (int c = 0; c < 3; ++c) {
      plane_[c].assign(size_t(width) * cfg.slice_h, 0);
      low_[c] = c == 0 ? 0 : -((1 << n_) - 1);
      high_[c] = (1 << n_) - 1;
      mid_[c] = c == 0 ? 1 << (n_ - 1) : 0;
    }
    k_.assign(size_t(width / 8), std::array<int, 12>{});
  }

  std::vector<RefBlock> run() {
    std::vector<RefBlock> out;
    const int per_row = width_ / 8;
    const int nb = per_row * (cfg_.slice_h / 2);
    std::vector<int> fullness;
    int used = 0;
    for (int b = 0; b < nb; ++b) {
      RefBlock block;
      const int row = b / per_row;
      const int x0 = (b % per_row) * 8;
      block.qp = cfg_.qp_init;
      if (b >= 8) {
        int j = 0;
        for (int i = 1; i <= 15; ++i)
          if (fullness[size_t(b - 8)] >= cfg_.th[i]) ++j;
        block.qp = cfg_.qp[j];
      }
      if (block.qp > 2 * n_ - 1) block.qp = 2 * n_ - 1;
      int s[3];
      int k[3][4];
      for (int c = 0; c < 3; ++c) {
        s[c] = c == 0 ? block.qp / 2 : (block.qp + 1) / 2;
        for (int g = 0; g < 4; ++g)
          k[c][g] = row == 0 ? std::max(0, 2 - s[c]) : k_[size_t(x0 / 8)][size_t(4 * c + g)];
      }

      if (source_) {
        int src[3][16];
        for (int c = 0; c < 3; ++c)
          for (int i = 0; i < 16; ++i)
            src[c][i] = (*source_)[size_t(c)][size_t(2 * row + i / 8) * width_ + x0 + i % 8];
        expected_.push_back(decide(src, s, k, block.qp, row, x0, used, b, nb));
      }

      // Parse
      int flag = 0;
      uint32_t map = 0;
      int value[3][16] = {};
      for (int step = 0; step < 4; ++step) {
        for (int sub = step == 0 ? 0 : 1; sub < 4; ++sub)
          while (fill_[sub] < (sub == 0 ? 20 : group_) && next_ < ns_) {
            for (int j = 0; j < 48; ++j)
              stream_[sub].push_back(uint8_t(bit_of(mem_, base_, size_t(48 * next_ + j))));
            ++next_;
            fill_[sub] += 48;
          }
        size_t start[4];
        for (int sub = 0; sub < 4; ++sub) start[sub] = pos_[sub];
        if (step == 0) {
          const int b0 = bit(0);
          const int b1 = bit(0);
          if (b0 == 0) {
            block.mode = b1 ? SCH_MODE_DPCM : SCH_MODE_TRANSFORM;
          } else if (b1 == 0) {
            block.mode = SCH_MODE_BP;
            block.param = int(field(0, 5)) - 16;
          } else if (bit(0) == 0) {
            block.mode = SCH_MODE_MIDPOINT;
          } else {
            block.mode = SCH_MODE_FLAT;
            flag = bit(0);
            if (flag) map = field(0, 16);
          }
        }
        for (int c = 0; c < 3; ++c) {
          const int sub = c + 1;
          if (block.mode == SCH_MODE_MIDPOINT) {
            for (int j = 0; j < 4; ++j)
              value[c][4 * step + j] = int(field(sub, midpoint_bits({n_, cfg_.bpp}, c)));
          } else if (block.mode == SCH_MODE_FLAT) {
            if (step == 0) {
              value[c][0] = int(field(sub, comp_width(n_, c)));
              if (flag) value[c][1] = int(field(sub, comp_width(n_, c)));
            }
          } else {
            for (int j = 0; j < 4; ++j) {
              int ones = 0;
              while (ones < 8 && bit(sub)) ++ones;
              int m = 0;
              if (ones == 8) {
                m = int(field(sub, n_ + 4));
              } else {
                m = (ones << k[c][step]) + int(field(sub, k[c][step]));
              }
              value[c][4 * step + j] = m;
            }
          }
        }
        for (int sub = step == 0 ? 0 : 1; sub < 4; ++sub) {
          const int len = int(pos_[sub] - start[sub]);
          fill_[sub] -= len;
          block.bits += len;
        }
      }

      for (int c = 0; c < 3; ++c)
        for (int i = 0; i < 16; ++i) block.value[c][i] = value[c][i];
      block.flag = flag;
      block.map = map;
      reconstruct(block.mode, block.param, flag, map, value, s, row, x0, block.rec);
      if (block.mode == SCH_MODE_DPCM) block.param = dpcm_predictor(row, x0);
      if (block.mode == SCH_MODE_BP && !cfg_.has_bp)
        for (int c = 0; c < 3; ++c)
          for (int i = 0; i < 16; ++i) block.rec[c][i] = mid_[c];

      // Context for the next blocks
      for (int c = 0; c < 3; ++c)
        for (int i = 0; i < 16; ++i)
          plane_[c][size_t(2 * row + i / 8) * width_ + x0 + i % 8] = block.rec[c][i];
      const bool adaptive = block.mode <= SCH_MODE_BP;
      for (int c = 0; c < 3; ++c)
        for (int g = 0; g < 4; ++g) {
          int next_k = k[c][g];
          if (adaptive) {
            const int mean = (value[c][4 * g] + value[c][4 * g + 1] + value[c][4 * g + 2] +
                              value[c][4 * g + 3]) / 4;
            int length = 0;
            while ((mean >> length) > 0) ++length;
            next_k = std::min(n_ + 3, length);
          }
          k_[size_t(x0 / 8)][size_t(4 * c + g)] = next_k;
        }
      const int previous = fullness.empty() ? tail_ : fullness.back();
      fullness.push_back(std::max(-32768, std::min(32767, previous + block.bits - 16 * cfg_.bpp)));
      used += block.bits;
      out.push_back(block);
    }
    return out;
  }

  bool overrun() const { return overrun_; }

  // Source planes turn on the decision check
  void set_source(const std::vector<std::vector<int>>* source) { source_ = source; }

  struct Expected {
    int mode;
    int param;
    int bits;
  };
  const std::vector<Expected>& expected() const { return expected_; }

 private:
  int at(int c, int y, int x) const { return plane_[c][size_t(y) * width_ + x]; }

  int clampc(int c, int64_t v) const {
    return int(std::max<int64_t>(low_[c], std::min<int64_t>(high_[c], v)));
  }

  static int level(int m) { return m % 2 == 0 ? m / 2 : -(m + 1) / 2; }
  static int zigzag(int q) { return q >= 0 ? 2 * q : -2 * q - 1; }

  static int choose(int k, int a, int b, int cc) {
    switch (k) {
      case 1: return a;
      case 2: return b;
      case 3: return cc;
      case 4: return a + b - cc;
      case 5: return a + floor_div(b - cc, 2);
      case 6: return b + floor_div(a - cc, 2);
      default: return floor_div(a + b, 2);
    }
  }

  int transform_pred(int c, int h, int row, int x0) const {
    if (row == 0) return mid_[c];
    int sum = 0;
    for (int j = 0; j < 4; ++j) sum += at(c, 2 * row - 1, x0 + 4 * h + j);
    return floor_div(sum + 2, 4);
  }

  int dpcm_predictor(int row, int x0) const {
    if (row == 0) return 1;
    int predictor = 1;
    long best = -1;
    for (int k = 1; k <= 7; ++k) {
      long e = 0;
      for (int x = x0; x < x0 + 8; ++x) {
        const int b = at(0, 2 * row - 2, x);
        const int a = x > 0 ? at(0, 2 * row - 1, x - 1) : b;
        const int cc = x > 0 ? at(0, 2 * row - 2, x - 1) : b;
        e += std::abs(clampc(0, choose(k, a, b, cc)) - at(0, 2 * row - 1, x));
      }
      if (best < 0 || e < best) {
        best = e;
        predictor = k;
      }
    }
    return predictor;
  }

  // Sample by sample, choosing the levels when src is given
  void dpcm_run(int predictor, const int s[3], int row, int x0, const int (*src)[16],
                int value[3][16], int rec[3][16]) const {
    for (int c = 0; c < 3; ++c)
      for (int i = 0; i < 16; ++i) {
        const int line = i / 8;
        const int x = x0 + i % 8;
        const int y = 2 * row + line;
        int b = 0;
        if (y == 0) b = mid_[c];
        else b = line == 1 ? rec[c][i - 8] : at(c, y - 1, x);
        int a = b;
        int cc = b;
        if (x > 0) {
          a = (i % 8 == 0) ? at(c, y, x - 1) : rec[c][i - 1];
          if (y > 0) cc = line == 1 ? (i % 8 == 0 ? at(c, y - 1, x - 1) : rec[c][i - 9])
                                    : at(c, y - 1, x - 1);
        }
        const int pred = clampc(c, choose(predictor, a, b, cc));
        if (src) {
          const int e = src[c][i] - pred;
          const int half = s[c] > 0 ? 1 << (s[c] - 1) : 0;
          const int q = (std::abs(e) + half) / (1 << s[c]);
          value[c][i] = zigzag(e < 0 ? -q : q);
        }
        rec[c][i] = clampc(c, pred + int64_t(level(value[c][i])) * (int64_t(1) << s[c]));
      }
  }

  void reconstruct(int mode, int param, int flag, uint32_t map, int value[3][16],
                   const int s[3], int row, int x0, int rec[3][16]) const {
    if (mode == SCH_MODE_TRANSFORM) {
      for (int c = 0; c < 3; ++c)
        for (int h = 0; h < 2; ++h) {
          const int pred = transform_pred(c, h, row, x0);
          int64_t a[2][4];
          for (int f = 0; f < 4; ++f) {
            const int64_t mf = (f == 0 || f == 2) ? 23170 : 14654;
            const int64_t step = mf * (int64_t(1) << s[c]);
            const int64_t sum_part = int64_t(level(value[c][4 * f + h])) * step;
            const int64_t diff_part = int64_t(level(value[c][4 * f + 2 + h])) * step;
            a[0][f] = sum_part + diff_part;
            a[1][f] = sum_part - diff_part;
          }
          for (int line = 0; line < 2; ++line) {
            const int64_t* v = a[line];
            const int64_t x[4] = {v[0] + 2 * v[1] + v[2] + v[3], v[0] + v[1] - v[2] - 2 * v[3],
                                  v[0] - v[1] - v[2] + 2 * v[3], v[0] - 2 * v[1] + v[2] - v[3]};
            for (int j = 0; j < 4; ++j) {
              const int64_t add = x[j] + 32768;
              const int64_t shifted = add >= 0 ? add / 65536 : -((-add + 65535) / 65536);
              rec[c][8 * line + 4 * h + j] = clampc(c, pred + shifted);
            }
          }
        }
    } else if (mode == SCH_MODE_DPCM) {
      dpcm_run(dpcm_predictor(row, x0), s, row, x0, nullptr, value, rec);
    } else if (mode == SCH_MODE_BP) {
      for (int c = 0; c < 3; ++c)
        for (int i = 0; i < 16; ++i) {
          int pred = mid_[c];
          if (row > 0) {
            const int x = std::max(0, std::min(width_ - 1, x0 + i % 8 + param));
            pred = at(c, 2 * row - 2 + i / 8, x);
          }
          rec[c][i] = clampc(c, pred + int64_t(level(value[c][i])) * (int64_t(1) << s[c]));
        }
    } else if (mode == SCH_MODE_MIDPOINT) {
      for (int c = 0; c < 3; ++c) {
        const int sh = comp_width(n_, c) - midpoint_bits({n_, cfg_.bpp}, c);
        const int offset = c == 0 ? 0 : 1 << n_;
        for (int i = 0; i < 16; ++i)
          rec[c][i] = clampc(c, value[c][i] * (1 << sh) + (1 << (sh - 1)) - offset);
      }
    } else {
      for (int c = 0; c < 3; ++c) {
        const int offset = c == 0 ? 0 : 1 << n_;
        for (int i = 0; i < 16; ++i) {
          const int which = flag && ((map >> i) & 1) ? 1 : 0;
          rec[c][i] = clampc(c, value[c][which] - offset);
        }
      }
    }
  }

  // Decision of section 6.2 over candidates built here from the source
  Expected decide(const int src[3][16], const int s[3], const int k[3][4], int qp, int row,
                  int x0, int used, int b, int nb) const {
    struct Candidate {
      bool offered = false;
      int param = 0;
      int bits = 0;
      int64_t dist = 0;
    } cand[5];
    unsigned mask = cfg_.mode_mask | SCH_MASK_MIDPOINT | SCH_MASK_FLAT;
    if (!cfg_.has_bp) mask &= ~SCH_MASK_BP;
    auto rice_bits = [&](const int value[3][16]) {
      int bits = 0;
      for (int c = 0; c < 3; ++c)
        for (int i = 0; i < 16; ++i) {
          const int kk = k[c][i / 4];
          const int m = value[c][i];
          bits += (m >> kk) < 8 ? (m >> kk) + 1 + kk : 8 + n_ + 4;
        }
      return bits;
    };
    auto distortion = [&](const int rec[3][16]) {
      int64_t d = 0;
      for (int i = 0; i < 16; ++i)
        d += 12 * int64_t(src[0][i] - rec[0][i]) * (src[0][i] - rec[0][i]) +
             2 * int64_t(src[1][i] - rec[1][i]) * (src[1][i] - rec[1][i]) +
             3 * int64_t(src[2][i] - rec[2][i]) * (src[2][i] - rec[2][i]);
      return d;
    };

    // Flat or two-color
    std::vector<std::array<int, 3>> colors;
    for (int i = 0; i < 16; ++i) {
      const std::array<int, 3> color = {src[0][i], src[1][i], src[2][i]};
      if (std::find(colors.begin(), colors.end(), color) == colors.end()) colors.push_back(color);
    }
    const bool qualifies = colors.size() <= 2;
    if (qualifies) {
      cand[0].offered = true;
      cand[0].bits = colors.size() == 1 ? 3 + 1 + 3 * n_ + 2 : 3 + 1 + 16 + 2 * (3 * n_ + 2);
    }

    // Transform
    if (mask & SCH_MASK_TRANSFORM) {
      int value[3][16];
      for (int c = 0; c < 3; ++c)
        for (int h = 0; h < 2; ++h) {
          const int pred = transform_pred(c, h, row, x0);
          int64_t t[2][4];
          for (int line = 0; line < 2; ++line) {
            int r[4];
            for (int j = 0; j < 4; ++j) r[j] = src[c][8 * line + 4 * h + j] - pred;
            t[line][0] = r[0] + r[1] + r[2] + r[3];
            t[line][1] = 2 * r[0] + r[1] - r[2] - 2 * r[3];
            t[line][2] = r[0] - r[1] - r[2] + r[3];
            t[line][3] = r[0] - 2 * r[1] + 2 * r[2] - r[3];
          }
          for (int f = 0; f < 4; ++f) {
            const int64_t mf = (f == 0 || f == 2) ? 23170 : 14654;
            const int64_t coefficient[2] = {t[0][f] + t[1][f], t[0][f] - t[1][f]};
            for (int d = 0; d < 2; ++d) {
              const int64_t magnitude =
                  (std::llabs(coefficient[d]) * mf + 21845 * (int64_t(1) << s[c])) /
                  (int64_t(1) << (16 + s[c]));
              const int signed_level = int(coefficient[d] < 0 ? -magnitude : magnitude);
              value[c][4 * f + 2 * d + h] = zigzag(signed_level);
            }
          }
        }
      int rec[3][16];
      reconstruct(SCH_MODE_TRANSFORM, 0, 0, 0, value, s, row, x0, rec);
      cand[1] = {true, 0, 2 + rice_bits(value), distortion(rec)};
    }

    // DPCM
    if (mask & SCH_MASK_DPCM) {
      int value[3][16];
      int rec[3][16];
      const int predictor = dpcm_predictor(row, x0);
      dpcm_run(predictor, s, row, x0, src, value, rec);
      cand[2] = {true, predictor, 2 + rice_bits(value), distortion(rec)};
    }

    // Block prediction
    if ((mask & SCH_MASK_BP) && row > 0) {
      int best = 0;
      long best_sad = -1;
      for (int o = -16; o <= 15; ++o) {
        if (x0 + o < 0 || x0 + o + 7 > width_ - 1) continue;
        long sad = 0;
        for (int c = 0; c < 3; ++c)
          for (int i = 0; i < 16; ++i)
            sad += std::abs(src[c][i] - at(c, 2 * row - 2 + i / 8, x0 + i % 8 + o));
        if (best_sad < 0 || sad < best_sad ||
            (sad == best_sad && (std::abs(o) < std::abs(best) ||
                                 (std::abs(o) == std::abs(best) && o < best)))) {
          best_sad = sad;
          best = o;
        }
      }
      int value[3][16];
      for (int c = 0; c < 3; ++c)
        for (int i = 0; i < 16; ++i) {
          const int e = src[c][i] - at(c, 2 * row - 2 + i / 8, x0 + i % 8 + best);
          const int half = s[c] > 0 ? 1 << (s[c] - 1) : 0;
          const int q = (std::abs(e) + half) / (1 << s[c]);
          value[c][i] = zigzag(e < 0 ? -q : q);
        }
      int rec[3][16];
      reconstruct(SCH_MODE_BP, best, 0, 0, value, s, row, x0, rec);
      cand[3] = {true, best, 7 + rice_bits(value), distortion(rec)};
    }

    // Midpoint
    {
      int value[3][16];
      int bits = 3;
      for (int c = 0; c < 3; ++c) {
        const int width = midpoint_bits({n_, cfg_.bpp}, c);
        const int offset = c == 0 ? 0 : 1 << n_;
        for (int i = 0; i < 16; ++i)
          value[c][i] = (src[c][i] + offset) / (1 << (comp_width(n_, c) - width));
        bits += 16 * width;
      }
      int rec[3][16];
      reconstruct(SCH_MODE_MIDPOINT, 0, 0, 0, value, s, row, x0, rec);
      cand[4] = {true, 0, bits, distortion(rec)};
    }

    const int rf = std::max(3 + 16 * (midpoint_bits({n_, cfg_.bpp}, 0) +
                                      midpoint_bits({n_, cfg_.bpp}, 1) +
                                      midpoint_bits({n_, cfg_.bpp}, 2)),
                            20 + 2 * (3 * n_ + 2));
    Expected out = {-1, 0, 0};
    int chosen = -1;
    int64_t best_cost = 0;
    for (int m = 0; m < 5; ++m) {
      if (!cand[m].offered) continue;
      if (qualifies && cand[m].dist != 0) continue;
      if (int64_t(used) + cand[m].bits + int64_t(rf) * (nb - b - 1) + tail_ > budget_) continue;
      if (m >= 1 && m <= 3 && cand[m].bits > cap_bits(n_, cfg_.bpp, qp)) continue;
      const int64_t cost = 16 * cand[m].dist + int64_t(cfg_.lambda[qp]) * cand[m].bits;
      if (chosen < 0 || cost < best_cost) {
        chosen = m;
        static const int kModeOf[5] = {SCH_MODE_FLAT, SCH_MODE_TRANSFORM, SCH_MODE_DPCM,
                                       SCH_MODE_BP, SCH_MODE_MIDPOINT};
        out = {kModeOf[m], cand[m].param, cand[m].bits};
        best_cost = cost;
      }
    }
    return out;
  }

  int bit(int sub) {
    const size_t at = pos_[sub]++;
    if (at >= stream_[sub].size()) {
      overrun_ = true;
      return 0;
    }
    return stream_[sub][at];
  }

  uint32_t field(int sub, int count) {
    uint32_t v = 0;
    for (int i = 0; i < count; ++i) v |= uint32_t(bit(sub)) << i;
    return v;
  }

  const SchConfig& cfg_;
  int n_;
  int width_;
  const std::vector<uint8_t>& mem_;
  size_t base_;
  int budget_ = 0;
  int ns_ = 0;
  int group_ = 0;
  int tail_ = 0;
  int low_[3];
  int high_[3];
  int mid_[3];
  std::vector<int> plane_[3];
  std::vector<std::array<int, 12>> k_;
  const std::vector<std::vector<int>>* source_ = nullptr;
  std::vector<Expected> expected_;
  std::vector<uint8_t> stream_[4];
  size_t pos_[4] = {0, 0, 0, 0};
  int fill_[4] = {0, 0, 0, 0};
  int next_ = 0;
  bool overrun_ = false;
};

// Compares the model's decoded blocks of every slice with the separate
// decoder, and returns the number of slices that overran there.
int compare_reference(const SchConfig& cfg, const std::vector<uint8_t>& mem,
                      const std::vector<BlockInfo>& decoded, Check& check,
                      const std::vector<uint32_t>* frame = nullptr) {
  const int spr = (cfg.frame_w + cfg.slice_w - 1) / cfg.slice_w;
  const int count = spr * (cfg.frame_h / cfg.slice_h);
  const int budget = cfg.slice_w * cfg.slice_h * cfg.bpp;
  const size_t slice_bytes = size_t(16 * ((budget + 127) / 128));
  size_t index = 0;
  int overruns = 0;
  for (int s = 0; s < count; ++s) {
    const int col = s % spr;
    const int width = col == spr - 1 ? cfg.frame_w - (spr - 1) * cfg.slice_w : cfg.slice_w;
    RefDecoder ref(cfg, width, mem, size_t(s) * slice_bytes);
    std::vector<std::vector<int>> source(3, std::vector<int>(size_t(width) * cfg.slice_h));
    if (frame) {
      for (int y = 0; y < cfg.slice_h; ++y)
        for (int x = 0; x < width; ++x) {
          int sample[3];
          source_sample((*frame)[size_t((s / spr) * cfg.slice_h + y) * cfg.frame_w +
                                 size_t(col * cfg.slice_w + x)],
                        cfg.depth, sample);
          for (int c = 0; c < 3; ++c) source[size_t(c)][size_t(y) * width + x] = sample[c];
        }
      ref.set_source(&source);
    }
    const std::vector<RefBlock> blocks = ref.run();
    if (frame) {
      const auto& expected = ref.expected();
      for (size_t b = 0; b < blocks.size(); ++b)
        if (!check.expect(expected[b].mode == blocks[b].mode &&
                              expected[b].param == blocks[b].param &&
                              expected[b].bits == blocks[b].bits,
                          text("slice %d block %zu: decision gives mode %d param %d bits %d, "
                               "stream has mode %d param %d bits %d",
                               s, b, expected[b].mode, expected[b].param, expected[b].bits,
                               blocks[b].mode, blocks[b].param, blocks[b].bits)))
          break;
    }
    overruns += ref.overrun();
    for (const RefBlock& block : blocks) {
      if (!check.expect(index < decoded.size(), "model decoded fewer blocks")) return overruns;
      const BlockInfo& info = decoded[index++];
      bool same = info.slice == s && info.mode == block.mode && info.bits == block.bits &&
                  info.qp_rc == block.qp && info.param == block.param;
      for (int i = 0; i < 16; ++i)
        same &= info.recon[i] ==
                sch_pack_ycocg(block.rec[0][i], block.rec[1][i], block.rec[2][i]);
      if (!check.expect(same, text("slice %d block %d: separate decoder gives mode %d bits %d "
                                   "QP %d, model mode %d bits %d QP %d",
                                   s, info.n, block.mode, block.bits, block.qp, info.mode,
                                   info.bits, info.qp_rc)))
        return overruns;
    }
  }
  check.expect(index == decoded.size(), "model decoded more blocks");
  return overruns;
}

// =============================================================================
// Images
// =============================================================================

struct Frame {
  int width = 0;
  int height = 0;
  int depth = 8;
  std::vector<uint32_t> pixels;
};

uint32_t pack_rgb(int r, int g, int b) {
  return uint32_t(r) | uint32_t(g) << 10 | uint32_t(b) << 20;
}

int clamp_sample(double v, int depth) {
  const int high = (1 << depth) - 1;
  const int i = int(v + 0.5);
  return i < 0 ? 0 : (i > high ? high : i);
}

enum Kind { kSmooth, kPhoto, kGraphic, kNoise, kTwoColor, kMixed, kGrain };
const char* kKindName[] = {"smooth", "photo", "graphic", "noise", "two-color", "mixed", "grain"};

Frame make_frame(int width, int height, int depth, Kind kind, unsigned seed) {
  Frame f;
  f.width = width;
  f.height = height;
  f.depth = depth;
  f.pixels.resize(size_t(width) * height);
  std::mt19937 rng(seed);
  const double scale = double((1 << depth) - 1) / 255.0;
  std::uniform_int_distribution<int> full(0, (1 << depth) - 1);
  std::normal_distribution<double> grain(0.0, 2.0);

  // Random shapes for the photo and graphic kinds
  struct Shape {
    double x, y, rx, ry, r, g, b, slope;
  };
  std::vector<Shape> shapes;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int i = 0; i < 24; ++i)
    shapes.push_back({unit(rng) * width, unit(rng) * height,
                      8 + unit(rng) * width / 3, 4 + unit(rng) * height / 2,
                      unit(rng) * 255, unit(rng) * 255, unit(rng) * 255,
                      unit(rng) * 2 - 1});

  std::vector<uint32_t> colors(256);
  for (auto& color : colors) color = pack_rgb(full(rng), full(rng), full(rng));

  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      Kind here = kind;
      if (kind == kMixed) here = Kind(((x / 40) + (y / 20)) % 5);
      double r = 0;
      double g = 0;
      double b = 0;
      uint32_t pixel = 0;
      switch (here) {
        case kSmooth:
          r = 128 + 100 * std::sin(x / 37.0) * std::cos(y / 23.0);
          g = 255.0 * x / width;
          b = 128 + 90 * std::sin((x + 2 * y) / 51.0);
          pixel = pack_rgb(clamp_sample(r * scale, depth),
                           clamp_sample(g * scale, depth),
                           clamp_sample(b * scale, depth));
          break;
        case kPhoto:
          r = g = b = 96;
          for (const Shape& s : shapes) {
            const double dx = (x - s.x) / s.rx;
            const double dy = (y - s.y) / s.ry;
            if (dx * dx + dy * dy < 1) {
              r = s.r + 30 * s.slope * dx;
              g = s.g + 30 * s.slope * dy;
              b = s.b - 20 * s.slope * dx;
            }
          }
          pixel = pack_rgb(clamp_sample((r + grain(rng)) * scale, depth),
                           clamp_sample((g + grain(rng)) * scale, depth),
                           clamp_sample((b + grain(rng)) * scale, depth));
          break;
        case kGraphic: {
          pixel = colors[0];
          for (size_t i = 0; i < shapes.size(); ++i) {
            const Shape& s = shapes[i];
            if (std::abs(x - s.x) < s.rx / 2 && std::abs(y - s.y) < s.ry / 2)
              pixel = colors[1 + i];
          }
          if ((x * 7 + y * 3) % 97 < 2 || (y % 31) == 5) pixel = colors[100];
          break;
        }
        case kNoise:
          pixel = pack_rgb(full(rng), full(rng), full(rng));
          break;
        case kGrain: {
          // Uniform noise over 2^(N-6) codes around the midpoint
          const int base = 1 << (depth - 1);
          const int span = (1 << (depth - 6)) - 1;
          pixel = pack_rgb(base + (full(rng) & span), base + (full(rng) & span),
                           base + (full(rng) & span));
          break;
        }
        default: {
          // Two colors per block
          const int block = (y / 2) * (width / 8) + x / 8;
          const uint32_t a = colors[size_t(block * 2) % 256];
          const uint32_t c = colors[size_t(block * 2 + 1) % 256];
          pixel = ((unsigned(block) * 2654435761u >> ((x & 7) + 8 * (y & 1))) & 1)
                      ? c : a;
          if (block % 5 == 0) pixel = a;
          break;
        }
      }
      f.pixels[size_t(y) * width + x] = pixel;
    }
  return f;
}

// =============================================================================
// Round-trip harness
// =============================================================================

struct Run {
  std::vector<uint8_t> mem;
  std::vector<BlockInfo> enc;
  std::vector<BlockInfo> dec;
  std::vector<uint32_t> out;
  bool overrun = false;
};

// Frame position of pixel i of a block
void block_pixel(const SchConfig& cfg, const BlockInfo& block, int i, int& x,
                 int& y) {
  const int spr = (cfg.frame_w + cfg.slice_w - 1) / cfg.slice_w;
  const int col = block.slice % spr;
  const int row = block.slice / spr;
  const int width = col == spr - 1 ? cfg.frame_w - (spr - 1) * cfg.slice_w
                                   : cfg.slice_w;
  const int per_row = width / 8;
  x = col * cfg.slice_w + (block.n % per_row) * 8 + (i & 7);
  y = row * cfg.slice_h + (block.n / per_row) * 2 + (i >> 3);
}

Rate rate_of(const SchConfig& cfg) { return {cfg.depth, cfg.bpp}; }

struct Stats {
  long blocks = 0;
  long modes[5] = {0, 0, 0, 0, 0};
};

// Every check that holds for any frame and legal configuration
Run check_frame(const SchConfig& cfg, const Frame& frame, const std::string& label,
                Stats* stats = nullptr) {
  Run run;
  Check check(label);
  try {
    sch_encode(cfg, frame.pixels, run.mem, &run.enc);
  } catch (const std::exception& failure) {
    check.expect(false, std::string("encoder threw: ") + failure.what());
    return run;
  }
  sch_decode(cfg, run.mem, run.out, &run.dec, &run.overrun);

  const Rate rate = rate_of(cfg);
  const int spr = (cfg.frame_w + cfg.slice_w - 1) / cfg.slice_w;
  const int sr = cfg.frame_h / cfg.slice_h;
  const long total_blocks = long(cfg.frame_w / 8) * (cfg.frame_h / 2);
  check.expect(long(run.enc.size()) == total_blocks,
               text("encoder gave %zu blocks, expected %ld", run.enc.size(), total_blocks));
  check.expect(run.dec.size() == run.enc.size(), "decoder block count differs");
  check.expect(!run.overrun, "overrun on a valid stream");
  check.expect(run.out.size() == frame.pixels.size(), "decoded frame size");
  if (check.errors()) return run;

  // Decoder against encoder and source
  const int high = (1 << cfg.depth) - 1;
  for (size_t b = 0; b < run.enc.size(); ++b) {
    const BlockInfo& e = run.enc[b];
    const BlockInfo& d = run.dec[b];
    if (stats) {
      ++stats->blocks;
      ++stats->modes[e.mode];
    }
    if (!check.expect(e.slice == d.slice && e.n == d.n && e.mode == d.mode &&
                          e.two_color == d.two_color && e.param == d.param &&
                          e.qp_rc == d.qp_rc && e.block_qp == d.block_qp &&
                          e.bits == d.bits,
                      text("slice %d block %d: decoder mode %d bits %d qp %d, "
                           "encoder mode %d bits %d qp %d",
                           e.slice, e.n, d.mode, d.bits, d.qp_rc, e.mode, e.bits,
                           e.qp_rc)))
      continue;

    int distinct = 1;
    uint32_t second = 0;
    for (int i = 0; i < 16; ++i) {
      int x = 0;
      int y = 0;
      block_pixel(cfg, e, i, x, y);
      const uint32_t in = frame.pixels[size_t(y) * cfg.frame_w + x];
      const uint32_t first = frame.pixels[size_t(y - (i >> 3)) * cfg.frame_w + x - (i & 7)];
      if (in != first) {
        if (distinct == 1) {
          distinct = 2;
          second = in;
        } else if (in != second) {
          distinct = 3;
        }
      }
      check.expect(e.recon[i] == d.recon[i],
                   text("slice %d block %d pixel %d: recon differs", e.slice, e.n, i));
      int src[3];
      int rec[3];
      source_sample(in, cfg.depth, src);
      recon_sample(e.recon[i], rec);
      for (int c = 0; c < 3; ++c) {
        const int bound = error_bound(e, c, rate);
        check.expect(std::abs(src[c] - rec[c]) <= bound,
                     text("slice %d block %d mode %d qp %d pixel %d comp %d: "
                          "error %d above %d",
                          e.slice, e.n, e.mode, e.block_qp, i, c,
                          std::abs(src[c] - rec[c]), bound));
      }
      const uint32_t shown = run.out[size_t(y) * cfg.frame_w + x];
      check.expect(shown == ycocg_to_rgb(rec[0], rec[1], rec[2], cfg.depth),
                   text("decoded pixel (%d,%d) is not the inverse of its recon", x, y));
      for (int c = 0; c < 3; ++c)
        check.expect(int((shown >> (10 * c)) & 0x3FF) <= high, "sample out of range");
    }
    if (distinct <= 2) {
      int a[3];
      int r[3];
      for (int i = 0; i < 16; ++i) {
        int x = 0;
        int y = 0;
        block_pixel(cfg, e, i, x, y);
        source_sample(frame.pixels[size_t(y) * cfg.frame_w + x], cfg.depth, a);
        recon_sample(e.recon[i], r);
        check.expect(a[0] == r[0] && a[1] == r[1] && a[2] == r[2],
                     text("slice %d block %d qualifies but is not exact", e.slice, e.n));
      }
    }
  }

  // Separate decoder and the budget rule per block
  check.expect(compare_reference(cfg, run.mem, run.dec, check, &frame.pixels) == 0,
               "separate decoder overran");
  {
    long used = 0;
    int slice = -1;
    for (const BlockInfo& block : run.enc) {
      if (block.slice != slice) {
        slice = block.slice;
        used = 0;
      }
      const int col = slice % spr;
      const int width = col == spr - 1 ? cfg.frame_w - (spr - 1) * cfg.slice_w : cfg.slice_w;
      const int nb = (width / 8) * (cfg.slice_h / 2);
      const int tail = 67 + 3 * (4 * (12 + cfg.depth) + 47) + 47;
      const int rf = std::max(3 + 16 * (midpoint_bits(rate, 0) + midpoint_bits(rate, 1) +
                                        midpoint_bits(rate, 2)),
                              20 + 2 * (3 * cfg.depth + 2));
      check.expect(used + block.bits + long(rf) * (nb - block.n - 1) + tail <=
                       long(cfg.slice_w) * cfg.slice_h * cfg.bpp,
                   text("slice %d block %d breaks the budget rule", slice, block.n));
      check.expect(block.mode > SCH_MODE_BP ||
                       block.bits <= cap_bits(cfg.depth, cfg.bpp, block.qp_rc),
                   text("slice %d block %d: mode %d costs %d bits, above the cap", slice,
                        block.n, block.mode, block.bits));
      used += block.bits;
    }
  }

  // Slice regions
  const int budget = cfg.slice_w * cfg.slice_h * cfg.bpp;
  const int slice_bytes = 16 * ((budget + 127) / 128);
  const int ns = budget / 48;
  const int tail = 67 + 3 * (4 * (12 + cfg.depth) + 47) + 47;
  check.expect(run.mem.size() == size_t(spr) * sr * slice_bytes, "memory image size");
  size_t first = 0;
  for (int s = 0; s < spr * sr; ++s) {
    std::vector<BlockInfo> blocks;
    while (first < run.enc.size() && run.enc[first].slice == s)
      blocks.push_back(run.enc[first++]);
    const size_t base = size_t(s) * slice_bytes;
    long used_bits = 0;
    for (const BlockInfo& block : blocks) used_bits += block.bits;
    check.expect(used_bits + tail <= budget,
                 text("slice %d uses %ld bits, above B - T", s, used_bits));

    const RefSlots slots = ref_slots(ns, cfg.depth, blocks);
    check.expect(!slots.short_of_bits, text("slice %d: substream short of bits", s));
    for (int sub = 0; sub < 4; ++sub)
      check.expect(slots.max_fill[sub] <= (sub == 0 ? 20 : 4 * (12 + cfg.depth)) + 47,
                   text("slice %d: fill %d of substream %d", s, slots.max_fill[sub], sub));
    SchSlotTrace trace;
    sch_slot_model(cfg, blocks, &trace);
    bool same = trace.used == slots.used && !trace.short_of_bits;
    for (int slot = 0; slot < ns && same; ++slot)
      same = trace.owner[size_t(slot)] == slots.owner[size_t(slot)] &&
             trace.word[size_t(slot)] == slots.word[size_t(slot)];
    check.expect(same, text("slice %d: slot owners differ from the reference", s));

    // Zero tail, zero bits past B and zero pad
    bool zero = true;
    for (size_t bit = size_t(slots.used) * 48; bit < size_t(slice_bytes) * 8 && zero; ++bit)
      zero = bit_of(run.mem, base, bit) == 0;
    check.expect(zero, text("slice %d: nonzero bit after the assigned slots", s));

    // Headers and raw chunks parsed from the rebuilt substreams
    Substreams streams = gather(run.mem, base, slots);
    long length[4] = {0, 0, 0, 0};
    for (const BlockInfo& block : blocks) {
      const size_t start = streams.pos[0];
      int mode = 0;
      if (!streams.read(0)) {
        mode = streams.read(0) ? SCH_MODE_DPCM : SCH_MODE_TRANSFORM;
      } else if (!streams.read(0)) {
        mode = SCH_MODE_BP;
        check.expect(int(streams.field(0, 5)) - 16 == block.param,
                     text("slice %d block %d: offset field", s, block.n));
      } else if (!streams.read(0)) {
        mode = SCH_MODE_MIDPOINT;
      } else {
        mode = SCH_MODE_FLAT;
        const int flag = streams.read(0);
        check.expect(flag == block.two_color, "flat flag");
        if (flag) {
          const uint32_t map = streams.field(0, 16);
          bool ok = true;
          for (int i = 0; i < 16; ++i)
            ok &= (((map >> i) & 1) != 0) == (block.recon[i] != block.recon[0]);
          check.expect(ok, text("slice %d block %d: two-color map", s, block.n));
        }
      }
      check.expect(mode == block.mode,
                   text("slice %d block %d: header mode %d, block mode %d", s,
                        block.n, mode, block.mode));
      check.expect(long(streams.pos[0] - start) == block.header_bits,
                   text("slice %d block %d: header length", s, block.n));
      length[0] += block.header_bits;
      streams.pos[0] = size_t(length[0]);

      for (int c = 0; c < 3; ++c) {
        const int sub = 1 + c;
        const int width = comp_width(cfg.depth, c);
        const int offset = c == 0 ? 0 : 1 << cfg.depth;
        if (block.mode == SCH_MODE_MIDPOINT) {
          const int bits = midpoint_bits(rate, c);
          const int sh = width - bits;
          for (int i = 0; i < 16; ++i) {
            const int code = int(streams.field(sub, bits));
            int rec[3];
            recon_sample(block.recon[i], rec);
            check.expect((code << sh) + (1 << (sh - 1)) - offset == rec[c],
                         text("slice %d block %d: midpoint code", s, block.n));
          }
        } else if (block.mode == SCH_MODE_FLAT) {
          int rec0[3];
          recon_sample(block.recon[0], rec0);
          check.expect(int(streams.field(sub, width)) - offset == rec0[c],
                       text("slice %d block %d: color 0", s, block.n));
          if (block.two_color) {
            int other = 0;
            while (other < 15 && block.recon[other] == block.recon[0]) ++other;
            int rec1[3];
            recon_sample(block.recon[other], rec1);
            check.expect(int(streams.field(sub, width)) - offset == rec1[c],
                         text("slice %d block %d: color 1", s, block.n));
          }
        }
        for (int g = 0; g < 4; ++g) length[sub] += block.group_bits[c][g];
        streams.pos[sub] = size_t(length[sub]);
      }
    }

    // Words are completed with zeros
    for (int sub = 0; sub < 4; ++sub) {
      bool clean = true;
      for (size_t bit = size_t(length[sub]); bit < streams.bits[size_t(sub)].size(); ++bit)
        clean &= streams.bits[size_t(sub)][bit] == 0;
      check.expect(clean, text("slice %d: substream %d not zero after its end", s, sub));
      check.expect(long(streams.bits[size_t(sub)].size()) >= length[sub],
                   text("slice %d: substream %d shorter than its content", s, sub));
    }
  }
  return run;
}

SchConfig make_config(const Rate& rate, int frame_w, int frame_h, int slice_w,
                      int slice_h) {
  SchConfig cfg;
  cfg.depth = rate.depth;
  cfg.bpp = rate.bpp;
  cfg.frame_w = frame_w;
  cfg.frame_h = frame_h;
  cfg.slice_w = slice_w;
  cfg.slice_h = slice_h;
  return cfg;
}

// =============================================================================
// Tests
// =============================================================================

void test_colour() {
  Check check("colour transform is lossless and in range");
  for (int depth : {8, 10}) {
    const int high = (1 << depth) - 1;
    std::vector<int> values;
    for (int v = 0; v < high; v += depth == 8 ? 1 : 11) values.push_back(v);
    values.push_back(high);
    for (int r : values)
      for (int g : values)
        for (int b : values) {
          int y = 0;
          int co = 0;
          int cg = 0;
          const uint32_t pixel = pack_rgb(r, g, b);
          rgb_to_ycocg(pixel, depth, y, co, cg);
          int ref[3];
          ref_ycocg(r, g, b, ref);
          if (!check.expect(y == ref[0] && co == ref[1] && cg == ref[2],
                            text("forward of %d %d %d", r, g, b)))
            return;
          check.expect(y >= 0 && y <= high && std::abs(co) <= high && std::abs(cg) <= high,
                       text("range of %d %d %d", r, g, b));
          check.expect(ycocg_to_rgb(y, co, cg, depth) == pixel,
                       text("inverse of %d %d %d", r, g, b));
          int back[3];
          recon_sample(sch_pack_ycocg(y, co, cg), back);
          check.expect(back[0] == y && back[1] == co && back[2] == cg, "packing");
        }
  }

  // Clamped inverse, worked by hand
  check.expect(ycocg_to_rgb(0, -255, 255, 8) == pack_rgb(0, 128, 1), "8-bit clamp");
  check.expect(ycocg_to_rgb(1023, 1023, -1023, 10) == pack_rgb(1023, 512, 1023),
               "10-bit clamp");
  int y = 0;
  int co = 0;
  int cg = 0;
  rgb_to_ycocg(0xFFFFFFFFu, 8, y, co, cg);
  check.expect(y == 255 && co == 0 && cg == 0, "upper bits ignored at 8 bits");
}

void test_tables() {
  Check check("reserves, costs and smallest slices match the format tables");
  const int rf[3] = {72, 99, 115};
  const int tail[3] = {495, 495, 519};
  const int nb_min[3] = {21, 18, 12};
  for (int i = 0; i < 3; ++i) {
    SchConfig cfg = make_config(kRates[i], 1920, 1080, 480, 108);
    check.expect(sch_rf(cfg) == rf[i], text("R_f %d", sch_rf(cfg)));
    check.expect(sch_tail(cfg) == tail[i], text("T %d", sch_tail(cfg)));
    check.expect(sch_s_c(cfg) == (cfg.depth == 8 ? 80 : 88), "S_C");
    check.expect(sch_qp_max(cfg) == 2 * cfg.depth - 1, "QP_MAX");
    // NB = 8 h / 2 blocks for a 64-pixel slice
    int nb = 1;
    while (nb * (16 * cfg.bpp - rf[i]) < tail[i]) ++nb;
    check.expect(nb == nb_min[i], text("smallest NB %d", nb));

    // Cost cap per QP, from the format table
    const int cap_low[3] = {416, 416, 512};
    const int cap_high[3] = {288, 384, 480};
    for (int qp = 0; qp <= 2 * cfg.depth - 1; ++qp)
      check.expect(sch_cost_cap(cfg, qp) == (qp <= cfg.depth - 2 ? cap_low[i] : cap_high[i]),
                   text("cost cap %d at QP %d, %d bpp", sch_cost_cap(cfg, qp), qp, cfg.bpp));
  }

  struct Row {
    int first;
    int last;
    int height[3];
  };
  const Row rows[] = {{64, 64, {6, 6, 4}},      {72, 80, {6, 4, 4}},
                      {88, 88, {4, 4, 4}},      {96, 136, {4, 4, 2}},
                      {144, 160, {4, 2, 2}},    {168, 1920, {2, 2, 2}}};
  for (const Row& row : rows)
    for (int w = row.first; w <= row.last; w += 8)
      for (int i = 0; i < 3; ++i)
        check.expect(sch_min_slice_h(w, kRates[i].depth, kRates[i].bpp) == row.height[i],
                     text("smallest SLICE_H for %d at %d bpp", w, kRates[i].bpp));

  SchConfig cfg;
  check.expect(sch_budget(cfg) == 480 * 108 * 8, "budget");
  check.expect(sch_slice_bytes(cfg) == 16 * ((480 * 108 * 8 + 127) / 128), "SLICE_BYTES");
  check.expect(sch_ns(cfg) == 480 * 108 * 8 / 48, "NS");
  check.expect(sch_spr(cfg) == 4 && sch_sr(cfg) == 10 && sch_last_w(cfg) == 480, "reset geometry");
  cfg.frame_w = 1000;
  cfg.frame_h = 1080;
  check.expect(sch_spr(cfg) == 3 && sch_last_w(cfg) == 40 && sch_nb(cfg, 2) == 5 * 54,
               "narrow last slice");
  SchConfig six = make_config(kRates[0], 64, 6, 64, 6);
  check.expect(sch_budget(six) == 2304 && sch_ns(six) == 48 && sch_slice_bytes(six) == 288,
               "smallest slice budget");
  check.expect(sch_shift(0, 7) == 3 && sch_shift(1, 7) == 4 && sch_shift(2, 0) == 0,
               "QP shifts");
}

void test_config() {
  Check check("configuration check");
  std::string why;
  SchConfig reset;
  check.expect(sch_config_legal(reset, &why), "reset configuration is illegal: " + why);
  check.expect(reset.frame_w == 1920 && reset.frame_h == 1080 && reset.slice_w == 480 &&
                   reset.slice_h == 108 && reset.depth == 8 && reset.bpp == 8 &&
                   reset.qp_init == 4,
               "reset values");
  bool tables = true;
  for (int i = 0; i < 16; ++i)
    tables &= reset.th[i] == 1200 * i - 12000 && reset.qp[i] == std::max(0, i - 3);
  for (int q = 0; q < 20; ++q) tables &= reset.lambda[q] == 5u << q;
  check.expect(tables, "reset tables");

  struct Case {
    const char* name;
    std::function<void(SchConfig&)> change;
    bool legal;
  };
  const Case cases[] = {
      {"FRAME_W 56", [](SchConfig& c) { c.frame_w = 56; }, false},
      {"FRAME_W 1928", [](SchConfig& c) { c.frame_w = 1928; }, false},
      {"FRAME_W 1916", [](SchConfig& c) { c.frame_w = 1916; }, false},
      {"FRAME_W 64", [](SchConfig& c) { c.frame_w = 64; c.slice_w = 64; }, true},
      {"SLICE_W FRAME_W + 8", [](SchConfig& c) { c.frame_w = 1280; c.slice_w = 1288; }, false},
      {"SLICE_W FRAME_W", [](SchConfig& c) { c.frame_w = 1280; c.slice_w = 1280; }, true},
      {"FRAME_H odd", [](SchConfig& c) { c.frame_h = 1079; }, false},
      {"FRAME_H 2160", [](SchConfig& c) { c.frame_h = 2160; }, true},
      {"FRAME_H 2268", [](SchConfig& c) { c.frame_h = 2268; }, false},
      {"FRAME_H not multiple", [](SchConfig& c) { c.frame_h = 1078; }, false},
      {"SLICE_W 60", [](SchConfig& c) { c.slice_w = 60; }, false},
      {"SLICE_W 1928", [](SchConfig& c) { c.slice_w = 1928; }, false},
      {"SLICE_W 1920", [](SchConfig& c) { c.slice_w = 1920; }, true},
      {"SLICE_H odd", [](SchConfig& c) { c.slice_h = 27; c.frame_h = 1080; }, false},
      {"smallest slice", [](SchConfig& c) { c.slice_w = 64; c.slice_h = 6; c.frame_h = 1080; }, true},
      {"below smallest", [](SchConfig& c) { c.slice_w = 64; c.slice_h = 4; c.frame_h = 1080; }, false},
      {"72 wide, 4 high at 8 bpp", [](SchConfig& c) { c.slice_w = 72; c.slice_h = 4; c.frame_h = 1080; }, true},
      {"72 wide, 4 high at 6 bpp", [](SchConfig& c) { c.slice_w = 72; c.slice_h = 4; c.frame_h = 1080; c.bpp = 6; }, false},
      {"168 wide, 2 high at 6 bpp", [](SchConfig& c) { c.slice_w = 168; c.slice_h = 2; c.frame_h = 1080; c.bpp = 6; }, true},
      {"8-bit 10 bpp", [](SchConfig& c) { c.bpp = 10; }, false},
      {"10-bit 8 bpp", [](SchConfig& c) { c.depth = 10; }, false},
      {"10-bit 10 bpp", [](SchConfig& c) { c.depth = 10; c.bpp = 10; }, true},
      {"10-bit without the build", [](SchConfig& c) { c.depth = 10; c.bpp = 10; c.has_10bit = false; }, false},
      {"QP_INIT 15 at 8 bit", [](SchConfig& c) { c.qp_init = 15; }, true},
      {"QP_INIT 16 at 8 bit", [](SchConfig& c) { c.qp_init = 16; }, false},
      {"QP_INIT 19 at 10 bit", [](SchConfig& c) { c.depth = 10; c.bpp = 10; c.qp_init = 19; }, true},
      {"QP_INIT 20 at 10 bit", [](SchConfig& c) { c.depth = 10; c.bpp = 10; c.qp_init = 20; }, false},
      {"window inside", [](SchConfig& c) { c.partial = true; c.win_col0 = 1; c.win_col1 = 3; c.win_row0 = 9; c.win_row1 = 9; }, true},
      {"window column past", [](SchConfig& c) { c.partial = true; c.win_col1 = 4; }, false},
      {"window row past", [](SchConfig& c) { c.partial = true; c.win_row1 = 10; }, false},
      {"window reversed", [](SchConfig& c) { c.partial = true; c.win_col0 = 2; c.win_col1 = 1; }, false},
      {"window ignored without PARTIAL", [](SchConfig& c) { c.win_col1 = 9; }, true},
  };
  for (const Case& item : cases) {
    SchConfig cfg;
    item.change(cfg);
    const bool legal = sch_config_legal(cfg, &why);
    check.expect(legal == item.legal, text("%s: legal %d, expected %d (%s)", item.name,
                                           legal, item.legal, why.c_str()));
  }

  // Exhaustive slice heights against the rule NB (16 bpp - R_f) >= T
  for (const Rate& rate : kRates)
    for (int w = 64; w <= 1920; w += 8)
      for (int h = 2; h <= 12; h += 2) {
        SchConfig cfg = make_config(rate, 1920, 2160, w, h);
        const int rf = rate.bpp == 6 ? 72 : (rate.bpp == 8 ? 99 : 115);
        const int tail = rate.depth == 8 ? 495 : 519;
        const bool rule = (w / 8) * (h / 2) * (16 * rate.bpp - rf) >= tail;
        check.expect(sch_config_legal(cfg, &why) == rule,
                     text("width %d height %d at %d bpp", w, h, rate.bpp));
      }

  // Refused frame leaves memory alone
  SchConfig bad;
  bad.qp_init = 30;
  std::vector<uint8_t> mem(16, 0x5A);
  std::vector<BlockInfo> blocks;
  sch_encode(bad, std::vector<uint32_t>(size_t(1920) * 1080, 0), mem, &blocks);
  check.expect(mem.size() == 16 && mem[0] == 0x5A && blocks.empty(),
               "refused frame touched memory");
}

void test_roundtrip() {
  struct Geometry {
    int frame_w;
    int frame_h;
    int slice_w;
    int slice_h;  // 0 for the smallest legal height
  };
  const Geometry geometries[] = {
      {64, 0, 64, 0},     {72, 0, 64, 0},      {128, 0, 64, 0},
      {136, 0, 64, 0},    {200, 0, 96, 0},     {256, 16, 256, 16},
      {480, 32, 480, 16}, {1920, 0, 64, 0},    {1912, 0, 64, 0},
      {1000, 8, 200, 8},  {1920, 24, 1920, 8}, {1920, 12, 1912, 12},
      {488, 20, 480, 10}, {960, 12, 168, 2},   {352, 36, 88, 12},
  };
  for (const Rate& rate : kRates)
    for (const Geometry& g : geometries) {
      int slice_h = g.slice_h;
      if (slice_h == 0) slice_h = sch_min_slice_h(g.slice_w, rate.depth, rate.bpp);
      int frame_h = g.frame_h ? g.frame_h : 2 * slice_h;
      if (frame_h % slice_h) frame_h = 2 * slice_h;
      SchConfig cfg = make_config(rate, g.frame_w, frame_h, g.slice_w, slice_h);
      std::string why;
      if (!sch_config_legal(cfg, &why)) {
        Check check("geometry table");
        check.expect(false, text("%dx%d slice %dx%d: %s", g.frame_w, frame_h, g.slice_w,
                                 slice_h, why.c_str()));
        continue;
      }
      const unsigned seed = unsigned(g.frame_w * 7 + frame_h * 13 + rate.bpp);
      for (Kind kind : {kSmooth, kPhoto, kGraphic, kMixed}) {
        const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kind, seed);
        check_frame(cfg, frame,
                    text("round trip %s %d bpp, frame %dx%d, slices %dx%d (last %d)",
                         kKindName[kind], rate.bpp, cfg.frame_w, cfg.frame_h,
                         cfg.slice_w, cfg.slice_h, sch_last_w(cfg)));
      }
    }

  // Full frames at the reset slice size, with QP_INIT and tables varied
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 960, 216, 480, 108);
    Stats stats;
    for (Kind kind : {kPhoto, kMixed}) {
      const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kind, 77);
      for (int qp_init : {0, 4, 2 * rate.depth - 1}) {
        cfg.qp_init = qp_init;
        check_frame(cfg, frame,
                    text("round trip %s %d bpp, QP_INIT %d", kKindName[kind], rate.bpp,
                         qp_init),
                    &stats);
      }
      SchConfig odd = cfg;
      for (int i = 0; i < 16; ++i) {
        odd.th[i] = int16_t(i * 50 - 400);
        odd.qp[i] = uint8_t(31 - i);
      }
      for (int q = 0; q < 20; ++q) odd.lambda[q] = (q * 977u + 13u) & 0xFFFFFFu;
      check_frame(odd, frame,
                  text("round trip %s %d bpp, unusual tables", kKindName[kind], rate.bpp),
                  &stats);
    }
    Check check(text("every mode occurs at %d bpp", rate.bpp));
    for (int m = 0; m < 5; ++m)
      check.expect(stats.modes[m] > 0, text("mode %d never chosen", m));
  }
}

void test_flat() {
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 256, 32, 128, 16);
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kTwoColor, 5);
    const Run run = check_frame(cfg, frame, text("two-color frame at %d bpp", rate.bpp));
    Check check(text("flat and two-color blocks exact at %d bpp", rate.bpp));
    long flat = 0;
    for (const BlockInfo& block : run.enc) {
      check.expect(block.block_qp == -1 || block.mode != SCH_MODE_FLAT, "flat block QP");
      if (block.mode == SCH_MODE_FLAT) {
        ++flat;
        check.expect(block.bits == (block.two_color ? 20 + 2 * (3 * rate.depth + 2)
                                                    : 4 + 3 * rate.depth + 2),
                     text("flat cost %d", block.bits));
      }
    }
    check.expect(flat * 2 > long(run.enc.size()),
                 text("only %ld of %zu blocks flat or two-color", flat, run.enc.size()));
  }
}

void test_noise() {
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 960, 216, 480, 108);
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kNoise, 11);
    const Run run = check_frame(cfg, frame, text("noise frame at %d bpp", rate.bpp));
    Check check(text("noise blocks are midpoint or two-color at %d bpp", rate.bpp));
    long other = 0;
    int example = -1;
    for (const BlockInfo& block : run.enc)
      if (block.mode != SCH_MODE_MIDPOINT && block.mode != SCH_MODE_FLAT) {
        if (example < 0) example = int(&block - &run.enc[0]);
        ++other;
      }
    check.expect(other == 0,
                 text("%ld of %zu blocks use another mode, first slice %d block %d "
                      "mode %d QP %d",
                      other, run.enc.size(), example >= 0 ? run.enc[size_t(example)].slice : -1,
                      example >= 0 ? run.enc[size_t(example)].n : -1,
                      example >= 0 ? run.enc[size_t(example)].mode : -1,
                      example >= 0 ? run.enc[size_t(example)].qp_rc : -1));
  }
}

void test_extremes() {
  Rate rate = kRates[2];
  SchConfig cfg = make_config(rate, 256, 32, 128, 16);
  Frame frame;
  frame.width = cfg.frame_w;
  frame.height = cfg.frame_h;
  frame.depth = 10;
  std::mt19937 rng(3);
  for (int y = 0; y < frame.height; ++y)
    for (int x = 0; x < frame.width; ++x) {
      const int zone = (x / 64) + 4 * (y / 16);
      uint32_t bits = rng();
      if (zone == 1) bits = ((x + y) & 1) ? 5 : 2;   // Co at +1023 and -1023
      if (zone == 2) bits = ((x / 2 + y) & 1) ? 2 : 5;  // Cg at +1023 and -1023
      if (zone == 3) bits = (x & 4) ? 7 : 0;
      if (zone == 5) bits = (rng() & 1) ? 2 : 5;
      frame.pixels.push_back(pack_rgb((bits & 1) ? 1023 : 0, (bits & 2) ? 1023 : 0,
                                      (bits & 4) ? 1023 : 0));
    }
  int lowest = 0;
  int highest = 0;
  for (uint32_t pixel : frame.pixels) {
    int s[3];
    source_sample(pixel, 10, s);
    lowest = std::min({lowest, s[1], s[2]});
    highest = std::max({highest, s[1], s[2]});
  }
  {
    Check check("10-bit extremes reach the chroma range limits");
    check.expect(lowest == -1023 && highest == 1023, text("%d to %d", lowest, highest));
  }
  for (int qp_init : {0, 19}) {
    cfg.qp_init = qp_init;
    check_frame(cfg, frame, text("10-bit extremes 0 and 1023, QP_INIT %d", qp_init));
  }
  SchConfig eight = make_config(kRates[1], 256, 32, 128, 16);
  Frame small = frame;
  small.depth = 8;
  for (uint32_t& pixel : small.pixels) pixel &= 0x0FF3FCFFu;
  check_frame(eight, small, "8-bit extremes 0 and 255");
}

void test_slot_model() {
  for (const Rate& rate : kRates) {
    Check check(text("slot model with the largest groups in consecutive steps, %d bpp",
                     rate.bpp));
    SchConfig cfg = make_config(rate, 64, 6, 64, 6);
    const int ns = sch_ns(cfg);
    const int group = sch_s_c(cfg);
    std::vector<BlockInfo> blocks;
    BlockInfo full{};
    full.header_bits = 20;
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) full.group_bits[c][g] = group;
    // As many largest blocks as the budget rule admits, then fewer bits
    const int budget = sch_budget(cfg);
    const int tail = sch_tail(cfg);
    int used = 0;
    while (used + full.header_bits + 12 * group + tail <= budget) {
      blocks.push_back(full);
      used += 20 + 12 * group;
    }
    check.expect(!blocks.empty(), "no largest block fits");
    SchSlotTrace trace;
    sch_slot_model(cfg, blocks, &trace);
    const RefSlots ref = ref_slots(ns, rate.depth, blocks);
    check.expect(!trace.short_of_bits && !ref.short_of_bits, "short of bits within budget");
    for (int s = 0; s < 4; ++s)
      check.expect(trace.max_fill[s] <= (s == 0 ? 20 : group) + 47 &&
                       trace.max_fill[s] == ref.max_fill[s],
                   text("fill %d of substream %d", trace.max_fill[s], s));
    bool same = trace.used == ref.used;
    for (int i = 0; i < ns; ++i)
      same &= trace.owner[size_t(i)] == ref.owner[size_t(i)] &&
              trace.word[size_t(i)] == ref.word[size_t(i)];
    check.expect(same, "owners differ from the reference");

    // One more largest block breaks the budget and must run short
    blocks.push_back(full);
    blocks.push_back(full);
    sch_slot_model(cfg, blocks, &trace);
    check.expect(trace.short_of_bits == ref_slots(ns, rate.depth, blocks).short_of_bits,
                 "shortfall disagrees with the reference");

    // Random lengths within the group limits
    std::mt19937 rng(unsigned(rate.bpp));
    for (int round = 0; round < 200; ++round) {
      std::vector<BlockInfo> random(size_t(1 + rng() % 40));
      for (BlockInfo& block : random) {
        block.header_bits = int(rng() % 21);
        for (int c = 0; c < 3; ++c)
          for (int g = 0; g < 4; ++g)
            block.group_bits[c][g] = (rng() & 3) == 0 ? group : int(rng() % (group + 1));
      }
      sch_slot_model(cfg, random, &trace);
      const RefSlots other = ref_slots(ns, rate.depth, random);
      bool equal = trace.used == other.used && trace.short_of_bits == other.short_of_bits;
      for (int i = 0; i < ns; ++i) equal &= trace.owner[size_t(i)] == other.owner[size_t(i)];
      long total = 0;
      for (const BlockInfo& block : random) {
        total += block.header_bits;
        for (int c = 0; c < 3; ++c)
          for (int g = 0; g < 4; ++g) total += block.group_bits[c][g];
      }
      if (total + tail <= budget) equal &= !trace.short_of_bits;
      if (!check.expect(equal, text("random round %d", round))) break;
    }
  }
}

void test_last_block_edge() {
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 128, 16, 128, 16);
    Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kGrain, 21);
    const int high = (1 << rate.depth) - 1;
    for (int y = 14; y < 16; ++y)
      for (int x = 120; x < 128; ++x)
        frame.pixels[size_t(y) * 128 + x] =
            (x < 124) ? pack_rgb(0, 0, 0) : pack_rgb(high, high / 3, high);
    frame.pixels[size_t(15) * 128 + 127] = pack_rgb(high / 2, 0, high);
    // QP 0 throughout, so every block asks for more than its share
    cfg.qp_init = 0;
    for (auto& qp : cfg.qp) qp = 0;
    const Run run = check_frame(cfg, frame, text("sharp edge in the last block, %d bpp", rate.bpp));
    Check check(text("budget nearly spent at the last block, %d bpp", rate.bpp));
    long before = 0;
    for (size_t i = 0; i + 1 < run.enc.size(); ++i) before += run.enc[i].bits;
    const int room = sch_budget(cfg) - sch_tail(cfg) - int(before);
    check.expect(room >= sch_rf(cfg) && room < sch_rf(cfg) + 4 * 16 * rate.bpp,
                 text("%d bits left for the last block", room));
    check.expect(run.enc.back().bits <= room, "last block above its room");
    check.expect(!run.enc.empty() && run.enc.back().mode != SCH_MODE_FLAT,
                 "the last block must not qualify");
  }
}

void test_alone() {
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 200, 0, 64, 0);
    cfg.slice_h = sch_min_slice_h(64, rate.depth, rate.bpp) * 2;
    cfg.frame_h = 2 * cfg.slice_h;
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kMixed, 8);
    Run run = check_frame(cfg, frame, text("frame for single slices, %d bpp", rate.bpp));
    Check check(text("each slice decodes alone, %d bpp", rate.bpp));
    const int count = sch_spr(cfg) * sch_sr(cfg);
    const size_t bytes = size_t(sch_slice_bytes(cfg));
    std::mt19937 rng(9);
    for (int s = 0; s < count; ++s) {
      std::vector<uint8_t> garbage(run.mem.size());
      for (auto& byte : garbage) byte = uint8_t(rng());
      std::copy(run.mem.begin() + long(s * bytes), run.mem.begin() + long((s + 1) * bytes),
                garbage.begin() + long(s * bytes));
      std::vector<uint32_t> out;
      std::vector<BlockInfo> blocks;
      bool overrun = false;
      sch_decode(cfg, garbage, out, &blocks, &overrun);
      const int col = s % sch_spr(cfg);
      const int row = s / sch_spr(cfg);
      bool same = true;
      for (int y = row * cfg.slice_h; y < (row + 1) * cfg.slice_h; ++y)
        for (int x = col * cfg.slice_w; x < col * cfg.slice_w + sch_slice_width(cfg, col); ++x)
          same &= out[size_t(y) * cfg.frame_w + x] == run.out[size_t(y) * cfg.frame_w + x];
      check.expect(same, text("slice %d differs among garbage", s));
    }
  }
}

void test_corrupt() {
  for (const Rate& rate : kRates) {
    Check check(text("corrupted data decodes in range, %d bpp", rate.bpp));
    SchConfig cfg = make_config(rate, 200, 0, 64, 0);
    cfg.slice_h = sch_min_slice_h(64, rate.depth, rate.bpp);
    cfg.frame_h = 4 * cfg.slice_h;
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kPhoto, 4);
    std::vector<uint8_t> valid;
    sch_encode(cfg, frame.pixels, valid, nullptr);
    const int ns = sch_ns(cfg);
    const int high = (1 << rate.depth) - 1;
    std::mt19937 rng(unsigned(rate.bpp * 31));
    int overruns = 0;
    for (int round = 0; round < 300; ++round) {
      std::vector<uint8_t> mem = valid;
      const int pattern = round % 4;
      for (size_t i = 0; i < mem.size(); ++i) {
        uint8_t& byte = mem[i];
        if (pattern == 0) byte = uint8_t(rng());
        else if (pattern == 1) byte = i % size_t(sch_slice_bytes(cfg)) < 6 ? 0 : 0xFF;
        else if (pattern == 2 && (rng() % 64) == 0) byte ^= uint8_t(1u << (rng() % 8));
        else if (pattern == 3 && (rng() % 4) == 0) byte = uint8_t(rng() | 0xC0);
      }
      std::vector<uint32_t> out;
      std::vector<BlockInfo> blocks;
      bool overrun = false;
      sch_decode(cfg, mem, out, &blocks, &overrun);
      bool in_range = out.size() == frame.pixels.size();
      for (uint32_t pixel : out)
        for (int c = 0; c < 3; ++c) in_range &= int((pixel >> (10 * c)) & 0x3FF) <= high;
      check.expect(in_range, text("round %d: pixel out of range", round));
      const int ref_overruns = compare_reference(cfg, mem, blocks, check);
      check.expect((ref_overruns > 0) == overrun,
                   text("round %d: overrun %d, separate decoder %d slices", round, overrun,
                        ref_overruns));

      // A slice that parsed more bits than its slots hold must report it
      std::vector<long> parsed(size_t(sch_spr(cfg) * sch_sr(cfg)), 0);
      for (const BlockInfo& block : blocks) parsed[size_t(block.slice)] += block.bits;
      bool past = false;
      for (long bits : parsed) past |= bits > 48L * ns;
      if (past) check.expect(overrun, text("round %d: parse past the budget, no overrun", round));
      // Slot 0 of zeros makes every header a transform code, and the ones
      // elsewhere make every level an escape, far past any budget.
      if (pattern == 1)
        check.expect(overrun && past, text("round %d: escapes without overrun", round));
      overruns += overrun;
    }
    check.expect(overruns > 0, "no round overran");
  }
}

void test_partial() {
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 1000, 0, 192, 0);
    cfg.slice_h = 8;
    cfg.frame_h = 5 * cfg.slice_h;
    const Frame old_frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kPhoto, 1);
    const Frame new_frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kGraphic, 2);
    std::vector<uint8_t> mem;
    sch_encode(cfg, old_frame.pixels, mem, nullptr);
    const std::vector<uint8_t> before = mem;

    // Window of one slice in the middle of the frame, and the last column
    for (int col : {2, 5}) {
      const int row = 2;
      SchConfig window = cfg;
      window.partial = true;
      window.win_col0 = window.win_col1 = col;
      window.win_row0 = window.win_row1 = row;
      const int width = sch_slice_width(cfg, col);
      std::vector<uint32_t> input;
      for (int y = 0; y < cfg.slice_h; ++y)
        for (int x = 0; x < width; ++x)
          input.push_back(new_frame.pixels[size_t(row * cfg.slice_h + y) * cfg.frame_w +
                                           size_t(col * cfg.slice_w + x)]);
      std::vector<uint8_t> updated = before;
      std::vector<BlockInfo> blocks;
      Check check(text("partial update of slice column %d, %d bpp", col, rate.bpp));
      sch_encode(window, input, updated, &blocks);

      // Expected: the old frame with that slice taken from the new frame
      Frame merged = old_frame;
      for (int y = 0; y < cfg.slice_h; ++y)
        for (int x = 0; x < width; ++x)
          merged.pixels[size_t(row * cfg.slice_h + y) * cfg.frame_w +
                        size_t(col * cfg.slice_w + x)] = input[size_t(y) * width + x];
      std::vector<uint8_t> expected;
      sch_encode(cfg, merged.pixels, expected, nullptr);
      check.expect(updated == expected, "memory differs from a full encode of the merged frame");
      const int s = row * sch_spr(cfg) + col;
      bool own = !blocks.empty();
      for (const BlockInfo& block : blocks) own &= block.slice == s;
      check.expect(own, "blocks of other slices reported");
      const size_t bytes = size_t(sch_slice_bytes(cfg));
      bool others = true;
      for (size_t i = 0; i < before.size(); ++i)
        if (i / bytes != size_t(s)) others &= updated[i] == before[i];
      check.expect(others, "bytes of other slices changed");
    }

    // Window of two columns and two rows
    SchConfig window = cfg;
    window.partial = true;
    window.win_col0 = 4;
    window.win_col1 = 5;
    window.win_row0 = 3;
    window.win_row1 = 4;
    const int width = cfg.slice_w + sch_last_w(cfg);
    std::vector<uint32_t> input;
    for (int y = 3 * cfg.slice_h; y < 5 * cfg.slice_h; ++y)
      for (int x = 4 * cfg.slice_w; x < 4 * cfg.slice_w + width; ++x)
        input.push_back(new_frame.pixels[size_t(y) * cfg.frame_w + x]);
    std::vector<uint8_t> updated = before;
    sch_encode(window, input, updated, nullptr);
    Frame merged = old_frame;
    for (int y = 3 * cfg.slice_h; y < 5 * cfg.slice_h; ++y)
      for (int x = 4 * cfg.slice_w; x < cfg.frame_w; ++x)
        merged.pixels[size_t(y) * cfg.frame_w + x] = new_frame.pixels[size_t(y) * cfg.frame_w + x];
    std::vector<uint8_t> expected;
    sch_encode(cfg, merged.pixels, expected, nullptr);
    Check check(text("partial update of a 2 by 2 window at the frame corner, %d bpp", rate.bpp));
    check.expect(updated == expected, "memory differs from a full encode of the merged frame");
    bool thrown = false;
    try {
      input.pop_back();
      sch_encode(window, input, updated, nullptr);
    } catch (const std::invalid_argument&) {
      thrown = true;
    }
    check.expect(thrown, "short window input accepted");
  }
}

// Encoder restricted to midpoint and flat/two-color, written separately
// from the model to check its decision, rate control and packing.
std::vector<uint8_t> reference_mask_encode(const SchConfig& cfg, const Frame& frame,
                                           std::vector<int>* modes) {
  const Rate rate = rate_of(cfg);
  const int n = cfg.depth;
  const int spr = (cfg.frame_w + cfg.slice_w - 1) / cfg.slice_w;
  const int sr = cfg.frame_h / cfg.slice_h;
  const int budget = cfg.slice_w * cfg.slice_h * cfg.bpp;
  const int slice_bytes = 16 * ((budget + 127) / 128);
  const int ns = budget / 48;
  const int qp_max = 2 * n - 1;
  const int group = 4 * (12 + n);
  const int tail = 67 + 3 * (group + 47) + 47;
  const int mid_cost = 3 + 16 * (midpoint_bits(rate, 0) + midpoint_bits(rate, 1) +
                                 midpoint_bits(rate, 2));
  const int rf = std::max(mid_cost, 20 + 2 * (3 * n + 2));
  std::vector<uint8_t> mem(size_t(spr) * sr * slice_bytes, 0);

  for (int s = 0; s < spr * sr; ++s) {
    const int col = s % spr;
    const int row = s / spr;
    const int width = col == spr - 1 ? cfg.frame_w - (spr - 1) * cfg.slice_w : cfg.slice_w;
    const int nb = (width / 8) * (cfg.slice_h / 2);
    std::vector<std::vector<int>> streams(4);
    std::vector<std::array<int, 16>> lengths;
    std::vector<int> fullness;
    int used = 0;
    for (int b = 0; b < nb; ++b) {
      int qp = cfg.qp_init;
      if (b >= 8) {
        int j = 0;
        for (int i = 1; i < 16; ++i) j += fullness[size_t(b - 8)] >= cfg.th[i];
        qp = std::min(int(cfg.qp[j]), qp_max);
      }
      int src[16][3];
      for (int i = 0; i < 16; ++i) {
        const int x = col * cfg.slice_w + (b % (width / 8)) * 8 + (i & 7);
        const int y = row * cfg.slice_h + (b / (width / 8)) * 2 + (i >> 3);
        source_sample(frame.pixels[size_t(y) * cfg.frame_w + x], n, src[i]);
      }
      int other = -1;
      bool qualifies = true;
      for (int i = 1; i < 16; ++i) {
        const bool same0 =
            src[i][0] == src[0][0] && src[i][1] == src[0][1] && src[i][2] == src[0][2];
        if (same0) continue;
        if (other < 0) other = i;
        qualifies &= src[i][0] == src[other][0] && src[i][1] == src[other][1] &&
                     src[i][2] == src[other][2];
      }
      // Midpoint
      long dist = 0;
      int codes[3][16];
      static const int weight[3] = {12, 2, 3};
      for (int c = 0; c < 3; ++c) {
        const int bits = midpoint_bits(rate, c);
        const int sh = comp_width(n, c) - bits;
        const int offset = c == 0 ? 0 : 1 << n;
        for (int i = 0; i < 16; ++i) {
          codes[c][i] = (src[i][c] + offset) >> sh;
          const int rec = (codes[c][i] << sh) + (1 << (sh - 1)) - offset;
          dist += long(weight[c]) * (rec - src[i][c]) * (rec - src[i][c]);
        }
      }
      const long lambda = cfg.lambda[qp];
      const int flat_cost = other < 0 ? 4 + 3 * n + 2 : 20 + 2 * (3 * n + 2);
      const long reserve = long(rf) * (nb - b - 1) + tail;
      const bool flat_allowed = qualifies && used + flat_cost + reserve <= budget;
      const bool mid_allowed = (!qualifies || dist == 0) && used + mid_cost + reserve <= budget;
      if (!flat_allowed && !mid_allowed) {
        std::printf("  separate encoder: no candidate allowed\n");
        return {};
      }
      bool use_flat = flat_allowed;
      if (flat_allowed && mid_allowed)
        use_flat = lambda * flat_cost <= 16 * dist + lambda * mid_cost;
      std::array<int, 16> len{};
      if (use_flat) {
        for (int bit : {1, 1, 1}) streams[0].push_back(bit);
        streams[0].push_back(other >= 0);
        if (other >= 0)
          for (int i = 0; i < 16; ++i)
            streams[0].push_back(src[i][0] == src[other][0] && src[i][1] == src[other][1] &&
                                 src[i][2] == src[other][2]);
        for (int c = 0; c < 3; ++c) {
          const int offset = c == 0 ? 0 : 1 << n;
          for (int color = 0; color < (other >= 0 ? 2 : 1); ++color) {
            const int value = src[color == 0 ? 0 : other][c] + offset;
            for (int i = 0; i < comp_width(n, c); ++i)
              streams[size_t(1 + c)].push_back((value >> i) & 1);
          }
          len[size_t(4 + 4 * c)] = comp_width(n, c) * (other >= 0 ? 2 : 1);
        }
        len[0] = other >= 0 ? 20 : 4;
      } else {
        for (int bit : {1, 1, 0}) streams[0].push_back(bit);
        for (int c = 0; c < 3; ++c) {
          const int bits = midpoint_bits(rate, c);
          for (int i = 0; i < 16; ++i)
            for (int j = 0; j < bits; ++j) streams[size_t(1 + c)].push_back((codes[c][i] >> j) & 1);
          for (int g = 0; g < 4; ++g) len[size_t(4 + 4 * c + g)] = 4 * bits;
        }
        len[0] = 3;
      }
      int cost = 0;
      for (int v : len) cost += v;
      if (modes) modes->push_back(use_flat ? SCH_MODE_FLAT : SCH_MODE_MIDPOINT);
      lengths.push_back(len);
      used += cost;
      const int previous = fullness.empty() ? tail : fullness.back();
      fullness.push_back(std::max(-32768, std::min(32767, previous + cost - 16 * cfg.bpp)));
    }

    // Multiplex
    const int limit[4] = {20, group, group, group};
    int fill[4] = {0, 0, 0, 0};
    size_t taken[4] = {0, 0, 0, 0};
    int next = 0;
    uint8_t* out = mem.data() + size_t(s) * slice_bytes;
    for (const auto& len : lengths)
      for (int step = 0; step < 4; ++step) {
        for (int sub = step == 0 ? 0 : 1; sub < 4; ++sub) {
          while (fill[sub] < limit[sub] && next < ns) {
            for (int j = 0; j < 48; ++j) {
              const size_t at = taken[sub] + size_t(j);
              const int bit = at < streams[size_t(sub)].size() ? streams[size_t(sub)][at] : 0;
              out[(48 * next + j) / 8] |= uint8_t(bit << ((48 * next + j) % 8));
            }
            taken[sub] += 48;
            ++next;
            fill[sub] += 48;
          }
        }
        for (int sub = step == 0 ? 0 : 1; sub < 4; ++sub)
          fill[sub] -= sub == 0 ? len[0] : len[size_t(4 * sub + step)];
      }
  }
  return mem;
}

void test_mode_mask() {
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 456, 0, 128, 0);
    cfg.slice_h = sch_min_slice_h(128, rate.depth, rate.bpp) * 3;
    cfg.frame_h = 2 * cfg.slice_h;
    cfg.mode_mask = SCH_MASK_MIDPOINT | SCH_MASK_FLAT;
    for (Kind kind : {kMixed, kTwoColor, kNoise}) {
      const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kind, 6);
      const Run run = check_frame(cfg, frame,
                                  text("mask midpoint and two-color, %s, %d bpp",
                                       kKindName[kind], rate.bpp));
      Check check(text("mask midpoint and two-color matches a separate encoder, %s, %d bpp",
                       kKindName[kind], rate.bpp));
      std::vector<int> modes;
      const std::vector<uint8_t> expected = reference_mask_encode(cfg, frame, &modes);
      bool same_modes = modes.size() == run.enc.size();
      for (size_t i = 0; same_modes && i < modes.size(); ++i)
        same_modes = modes[i] == run.enc[i].mode;
      check.expect(same_modes, "modes differ");
      check.expect(expected == run.mem, "memory image differs");
    }
  }

  // Masks that drop one mode at a time
  for (unsigned drop : {SCH_MASK_TRANSFORM, SCH_MASK_DPCM, SCH_MASK_BP}) {
    SchConfig cfg = make_config(kRates[1], 256, 32, 128, 16);
    cfg.mode_mask = SCH_MASK_ALL & ~drop;
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, 8, kMixed, 12);
    const Run run = check_frame(cfg, frame, text("mask without mode bit %u", drop));
    Check check(text("mask without mode bit %u is obeyed", drop));
    for (const BlockInfo& block : run.enc)
      check.expect(!((1u << block.mode) & drop), "masked mode chosen");
  }
}

void test_no_bp_decoder() {
  SchConfig cfg = make_config(kRates[1], 256, 32, 128, 16);
  cfg.mode_mask = SCH_MASK_BP | SCH_MASK_MIDPOINT | SCH_MASK_FLAT;
  const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, 8, kGraphic, 13);
  const Run run = check_frame(cfg, frame, "block prediction only");
  SchConfig plain = cfg;
  plain.has_bp = false;
  std::vector<uint32_t> out;
  std::vector<BlockInfo> blocks;
  bool overrun = false;
  bool unsupported = false;
  sch_decode(plain, run.mem, out, &blocks, &overrun, &unsupported);
  Check check("decoder without block prediction shows midpoints");
  long bp = 0;
  for (size_t i = 0; i < blocks.size() && i < run.enc.size(); ++i) {
    check.expect(blocks[i].mode == run.enc[i].mode && blocks[i].bits == run.enc[i].bits,
                 "parse differs");
    if (blocks[i].mode != SCH_MODE_BP) continue;
    ++bp;
    bool mid = true;
    for (int p = 0; p < 16; ++p) mid &= blocks[i].recon[p] == sch_pack_ycocg(128, 0, 0);
    check.expect(mid, "block-prediction block not at the midpoints");
  }
  check.expect(bp > 0 && unsupported && !overrun, text("%ld blocks, flag %d", bp, unsupported));

  // Encoder of a build without block prediction never chooses it
  SchConfig nobp = make_config(kRates[1], 256, 32, 128, 16);
  nobp.has_bp = false;
  const Run other = check_frame(nobp, frame, "encoder without block prediction");
  Check none("encoder without block prediction avoids it");
  for (const BlockInfo& block : other.enc) none.expect(block.mode != SCH_MODE_BP, "chosen");
}

// Predictor and offset choices recomputed from the reconstruction
void test_choices() {
  Check check("DPCM predictor and block-prediction offset follow their rules");
  long dpcm = 0;
  long bp = 0;
  for (const Rate& rate : kRates) {
    SchConfig cfg = make_config(rate, 256, 32, 128, 16);
    for (Kind kind : {kPhoto, kGraphic, kMixed}) {
      const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kind, 14);
      Run run = check_frame(cfg, frame, text("choices, %s, %d bpp", kKindName[kind], rate.bpp));
      const int spr = sch_spr(cfg);
      for (int s = 0; s < spr * sch_sr(cfg); ++s) {
        const int width = sch_slice_width(cfg, s % spr);
        std::vector<int> plane[3];
        for (auto& p : plane) p.assign(size_t(width) * cfg.slice_h, 0);
        std::vector<const BlockInfo*> blocks;
        for (const BlockInfo& block : run.enc)
          if (block.slice == s) blocks.push_back(&block);
        for (const BlockInfo* block : blocks) {
          const int x0 = (block->n % (width / 8)) * 8;
          const int row = block->n / (width / 8);
          auto at = [&](int c, int y, int x) { return plane[c][size_t(y) * width + x]; };
          if (block->mode == SCH_MODE_DPCM) {
            ++dpcm;
            int best = 1;
            if (row > 0) {
              long best_cost = -1;
              for (int k = 1; k <= 7; ++k) {
                long cost = 0;
                for (int x = x0; x < x0 + 8; ++x) {
                  const int b = at(0, 2 * row - 2, x);
                  const int a = x ? at(0, 2 * row - 1, x - 1) : b;
                  const int c = x ? at(0, 2 * row - 2, x - 1) : b;
                  const int table[8] = {0, a, b, c, a + b - c, a + ((b - c) >> 1),
                                        b + ((a - c) >> 1), (a + b) >> 1};
                  const int pred = std::min(std::max(table[k], 0), (1 << cfg.depth) - 1);
                  cost += std::abs(pred - at(0, 2 * row - 1, x));
                }
                if (best_cost < 0 || cost < best_cost) {
                  best_cost = cost;
                  best = k;
                }
              }
            }
            check.expect(block->param == best,
                         text("slice %d block %d: predictor %d, expected %d", s,
                              block->n, block->param, best));
          }
          if (block->mode == SCH_MODE_BP) {
            ++bp;
            long best_sad = -1;
            int best = 0;
            for (int o = -16; o <= 15; ++o) {
              if (x0 + o < 0 || x0 + o + 7 >= width) continue;
              long sad = 0;
              for (int i = 0; i < 16; ++i) {
                int src[3];
                const int x = (s % spr) * cfg.slice_w + x0 + (i & 7);
                const int y = (s / spr) * cfg.slice_h + 2 * row + (i >> 3);
                source_sample(frame.pixels[size_t(y) * cfg.frame_w + x], cfg.depth, src);
                for (int c = 0; c < 3; ++c)
                  sad += std::abs(src[c] - at(c, 2 * row - 2 + (i >> 3), x0 + (i & 7) + o));
              }
              const bool nearer = std::abs(o) < std::abs(best) ||
                                  (std::abs(o) == std::abs(best) && o < best);
              const bool better = best_sad < 0 || sad < best_sad || (sad == best_sad && nearer);
              if (better) {
                best_sad = sad;
                best = o;
              }
            }
            check.expect(block->param == best,
                         text("slice %d block %d: offset %d, expected %d", s, block->n,
                              block->param, best));
          }
          for (int i = 0; i < 16; ++i) {
            int rec[3];
            recon_sample(block->recon[i], rec);
            for (int c = 0; c < 3; ++c)
              plane[c][size_t(2 * row + (i >> 3)) * width + x0 + (i & 7)] = rec[c];
          }
        }
      }
    }
  }
  check.expect(dpcm > 0 && bp > 0, text("%ld DPCM and %ld block-prediction blocks", dpcm, bp));
}

// Rate control recomputed from the block costs
void test_rate_control() {
  struct Scenario {
    const char* name;
    Rate rate;
    int frame_w;
    int frame_h;
    int slice_w;
    int slice_h;
  };
  const Scenario scenarios[] = {
      {"mixed frame, 6 bpp", kRates[0], 480, 216, 240, 108},
      {"mixed frame, 8 bpp", kRates[1], 480, 216, 240, 108},
      {"mixed frame, 10 bpp", kRates[2], 480, 216, 240, 108},
      {"flat top reaching the lower clamp, 8 bpp", kRates[1], 480, 108, 480, 108},
      {"grain at QP 0 reaching the upper clamp, 10 bpp", kRates[2], 480, 108, 480, 108},
  };
  for (const Scenario& scenario : scenarios) {
    const Rate rate = scenario.rate;
    SchConfig cfg = make_config(rate, scenario.frame_w, scenario.frame_h, scenario.slice_w,
                                scenario.slice_h);
    Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kMixed, 15);
    int lowest = 0;
    int highest = 0;
    if (&scenario == &scenarios[3]) {
      const Frame photo = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kPhoto, 15);
      for (size_t i = 0; i < frame.pixels.size(); ++i)
        frame.pixels[i] = i < frame.pixels.size() * 2 / 3 ? pack_rgb(40, 80, 120) : photo.pixels[i];
    } else if (&scenario == &scenarios[4]) {
      frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kGrain, 15);
      // QP 0 below the upper clamp and QP 5 only at it
      for (int i = 1; i < 16; ++i) cfg.th[i] = 32767;
      for (auto& qp : cfg.qp) qp = 0;
      cfg.qp[15] = 5;
      cfg.qp_init = 0;
    } else {
      for (int i = 0; i < 16; ++i) cfg.qp[i] = uint8_t(i * 2 > 31 ? 31 : i * 2);
    }
    const Run run = check_frame(cfg, frame, text("rate control, %s", scenario.name));
    Check check(text("rate-control QP follows the fullness with delay 8, %s", scenario.name));
    const int qp_max = 2 * rate.depth - 1;
    std::vector<int> fullness;
    int slice = -1;
    for (const BlockInfo& block : run.enc) {
      if (block.slice != slice) {
        slice = block.slice;
        fullness.clear();
      }
      int expected = cfg.qp_init;
      if (block.n >= 8) {
        int j = 0;
        for (int i = 1; i < 16; ++i) j += fullness[size_t(block.n - 8)] >= cfg.th[i];
        expected = std::min(int(cfg.qp[j]), qp_max);
      }
      check.expect(block.qp_rc == expected,
                   text("slice %d block %d: QP %d, expected %d", block.slice, block.n,
                        block.qp_rc, expected));
      const int previous = fullness.empty() ? 67 + 3 * (4 * (12 + rate.depth) + 47) + 47
                                            : fullness.back();
      const int next = previous + block.bits - 16 * rate.bpp;
      lowest = std::min(lowest, next);
      highest = std::max(highest, next);
      fullness.push_back(std::max(-32768, std::min(32767, next)));
    }
    if (&scenario == &scenarios[3])
      check.expect(lowest < -32768, text("fullness only fell to %d", lowest));
    if (&scenario == &scenarios[4])
      check.expect(highest > 32767, text("fullness only rose to %d", highest));
  }
}

void test_threads() {
  SchConfig cfg;
  const Frame frame = make_frame(1920, 1080, 8, kMixed, 16);
  std::vector<uint8_t> parallel;
  std::vector<BlockInfo> parallel_blocks;
  const auto start = std::chrono::steady_clock::now();
  sch_encode(cfg, frame.pixels, parallel, &parallel_blocks);
  const double wall =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  SchConfig single = cfg;
  single.threads = 1;
  std::vector<uint8_t> serial;
  std::vector<BlockInfo> serial_blocks;
  const std::clock_t begin = std::clock();
  sch_encode(single, frame.pixels, serial, &serial_blocks);
  const double cpu = double(std::clock() - begin) / CLOCKS_PER_SEC;
  // Printed only, because a time measured on a shared machine varies from
  // run to run and so cannot decide a test.
  std::printf("encode of 1920x1080 at 8 bpp: %.3f s wall on all cores, %.3f s CPU in one thread\n",
              wall, cpu);

  Check check("threads give the same result as one thread");
  check.expect(parallel == serial, "memory images differ");
  bool same = parallel_blocks.size() == serial_blocks.size();
  for (size_t i = 0; same && i < serial_blocks.size(); ++i)
    same = parallel_blocks[i].slice == serial_blocks[i].slice &&
           parallel_blocks[i].n == serial_blocks[i].n &&
           parallel_blocks[i].bits == serial_blocks[i].bits;
  check.expect(same, "block lists differ");
  std::vector<uint32_t> out_parallel;
  std::vector<uint32_t> out_serial;
  std::vector<BlockInfo> decoded;
  bool overrun = false;
  sch_decode(cfg, parallel, out_parallel, &decoded, &overrun);
  sch_decode(single, parallel, out_serial, nullptr, &overrun);
  check.expect(out_parallel == out_serial, "decoded frames differ");
  check.expect(decoded.size() == serial_blocks.size(), "decoded block count");
}

// =============================================================================
// Block traces
// =============================================================================

bool same_info(const BlockInfo& a, const BlockInfo& b) {
  bool same = a.slice == b.slice && a.n == b.n && a.mode == b.mode &&
              a.two_color == b.two_color && a.param == b.param && a.qp_rc == b.qp_rc &&
              a.block_qp == b.block_qp && a.bits == b.bits && a.header_bits == b.header_bits;
  for (int c = 0; c < 3; ++c)
    for (int g = 0; g < 4; ++g) same &= a.group_bits[c][g] == b.group_bits[c][g];
  for (int i = 0; i < 16; ++i) same &= a.recon[i] == b.recon[i];
  return same;
}

// Frame position of a traced block, for the coding order
long trace_position(const SchConfig& cfg, int slice_row, int slice_col, int block_row, int x0) {
  const long y = long(slice_row) * cfg.slice_h + 2 * block_row;
  const long x = long(slice_col) * cfg.slice_w + x0;
  return y * cfg.frame_w + x;
}

int rice_bits(int m, int k, int depth) { return (m >> k) < 8 ? (m >> k) + 1 + k : 8 + depth + 4; }

// Checks one encoder trace against the outputs of the untraced encoder, the
// format's rules and a parse of the memory image by the separate decoder.
void check_trace(const SchConfig& cfg, const Frame& frame, const std::string& label) {
  Check check("trace, " + label);
  const Rate rate = rate_of(cfg);
  const int spr = (cfg.frame_w + cfg.slice_w - 1) / cfg.slice_w;
  const int sr = cfg.frame_h / cfg.slice_h;
  const int budget = cfg.slice_w * cfg.slice_h * cfg.bpp;
  const int tail = 67 + 3 * (4 * (12 + cfg.depth) + 47) + 47;
  const int rf = std::max(3 + 16 * (midpoint_bits(rate, 0) + midpoint_bits(rate, 1) +
                                    midpoint_bits(rate, 2)),
                          20 + 2 * (3 * cfg.depth + 2));
  const int qp_max = 2 * cfg.depth - 1;
  auto width_of = [&](int col) {
    return col == spr - 1 ? cfg.frame_w - (spr - 1) * cfg.slice_w : cfg.slice_w;
  };

  // Input of the window
  const int col0 = cfg.partial ? cfg.win_col0 : 0;
  const int col1 = cfg.partial ? cfg.win_col1 : spr - 1;
  const int row0 = cfg.partial ? cfg.win_row0 : 0;
  const int row1 = cfg.partial ? cfg.win_row1 : sr - 1;
  int in_w = 0;
  for (int col = col0; col <= col1; ++col) in_w += width_of(col);
  std::vector<uint32_t> input;
  for (int y = row0 * cfg.slice_h; y < (row1 + 1) * cfg.slice_h; ++y)
    for (int x = col0 * cfg.slice_w; x < col0 * cfg.slice_w + in_w; ++x)
      input.push_back(frame.pixels[size_t(y) * cfg.frame_w + x]);

  // Untraced and traced runs
  std::vector<uint8_t> plain_mem;
  std::vector<BlockInfo> plain;
  sch_encode(cfg, input, plain_mem, &plain);
  std::vector<uint8_t> mem;
  std::vector<BlockInfo> blocks;
  std::vector<SchEncTrace> trace;
  sch_encode_trace(cfg, input, mem, &blocks, &trace);
  check.expect(!plain.empty() && mem == plain_mem, "memory image differs from sch_encode");
  bool same = blocks.size() == plain.size();
  for (size_t i = 0; same && i < plain.size(); ++i) same = same_info(blocks[i], plain[i]);
  check.expect(same, "BlockInfo differs from sch_encode");
  check.expect(trace.size() == blocks.size(),
               text("%zu trace entries for %zu blocks", trace.size(), blocks.size()));
  if (check.errors()) return;

  // Blocks by slice and index
  std::vector<std::vector<const BlockInfo*>> by_slice(size_t(spr * sr));
  for (const BlockInfo& block : blocks) {
    auto& list = by_slice[size_t(block.slice)];
    if (list.size() <= size_t(block.n)) list.resize(size_t(block.n) + 1, nullptr);
    list[size_t(block.n)] = &block;
  }
  std::vector<std::vector<const SchEncTrace*>> trace_of(size_t(spr * sr));
  long previous = -1;
  for (const SchEncTrace& t : trace) {
    const bool valid = t.slice >= 0 && t.slice < spr * sr &&
                       t.slice == t.slice_row * spr + t.slice_col && t.width == width_of(t.slice_col) &&
                       t.nb == (t.width / 8) * (cfg.slice_h / 2) && t.n >= 0 && t.n < t.nb &&
                       t.block_row == t.n / (t.width / 8) && t.x0 == (t.n % (t.width / 8)) * 8 &&
                       size_t(t.slice) < by_slice.size() && size_t(t.n) < by_slice[size_t(t.slice)].size() &&
                       by_slice[size_t(t.slice)][size_t(t.n)];
    if (!check.expect(valid, text("slice %d block %d: geometry of the entry", t.slice, t.n))) return;
    const long position = trace_position(cfg, t.slice_row, t.slice_col, t.block_row, t.x0);
    check.expect(position > previous,
                 text("slice %d block %d out of coding order", t.slice, t.n));
    previous = position;
    auto& list = trace_of[size_t(t.slice)];
    if (list.size() <= size_t(t.n)) list.resize(size_t(t.n) + 1, nullptr);
    list[size_t(t.n)] = &t;
  }

  // Separate parse of every encoded slice
  const size_t slice_bytes = size_t(16 * ((budget + 127) / 128));
  std::vector<std::vector<RefBlock>> parsed(size_t(spr * sr));
  for (int s = 0; s < spr * sr; ++s)
    if (!by_slice[size_t(s)].empty()) {
      RefDecoder ref(cfg, width_of(s % spr), mem, size_t(s) * slice_bytes);
      parsed[size_t(s)] = ref.run();
    }

  unsigned mask = cfg.mode_mask | SCH_MASK_MIDPOINT | SCH_MASK_FLAT;
  if (!cfg.has_bp) mask &= ~SCH_MASK_BP;
  static const int kTieOrder[5] = {SCH_MODE_FLAT, SCH_MODE_TRANSFORM, SCH_MODE_DPCM, SCH_MODE_BP,
                                   SCH_MODE_MIDPOINT};
  // Slices interleave in coding order, so rate control is followed per slice
  std::vector<long> used_of(size_t(spr * sr), 0);
  std::vector<int> fullness_of(size_t(spr * sr), tail);
  for (const SchEncTrace& t : trace) {
    long& used = used_of[size_t(t.slice)];
    int& fullness = fullness_of[size_t(t.slice)];
    const BlockInfo& info = *by_slice[size_t(t.slice)][size_t(t.n)];
    const std::string where = text("slice %d block %d", t.slice, t.n);
    const int per_row = t.width / 8;

    // Chosen candidate against BlockInfo
    const SchTraceMode& pick = t.mode[t.chosen];
    bool agree = t.chosen == info.mode && pick.offered && pick.allowed && pick.bits == info.bits &&
                 pick.header_bits == info.header_bits && t.qp_rc == info.qp_rc &&
                 pick.two_color == info.two_color;
    if (info.mode == SCH_MODE_DPCM || info.mode == SCH_MODE_BP) agree &= pick.param == info.param;
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) agree &= pick.group_bits[c][g] == info.group_bits[c][g];
    for (int i = 0; i < 16; ++i) agree &= pick.recon[i] == info.recon[i];
    check.expect(agree, where + ": chosen candidate differs from BlockInfo");
    check.expect(t.lambda == cfg.lambda[t.qp_rc], where + ": lambda");

    // Levels of the chosen candidate as the separate decoder parses them
    const RefBlock& ref = parsed[size_t(t.slice)][size_t(t.n)];
    bool levels = ref.mode == t.chosen;
    for (int c = 0; c < 3; ++c)
      for (int i = 0; i < 16; ++i) levels &= ref.value[c][i] == pick.levels[c][i];
    if (t.chosen == SCH_MODE_FLAT) levels &= ref.flag == pick.two_color && ref.map == pick.map;
    check.expect(levels, where + ": levels differ from the parse of the memory image");

    // Source and line pair above
    bool source = true;
    for (int i = 0; i < 16; ++i) {
      int x = 0;
      int y = 0;
      block_pixel(cfg, info, i, x, y);
      int sample[3];
      source_sample(frame.pixels[size_t(y) * cfg.frame_w + x], cfg.depth, sample);
      for (int c = 0; c < 3; ++c) source &= t.source[c][i] == sample[c];
    }
    check.expect(source, where + ": source samples");
    check.expect(t.has_above == (t.block_row > 0), where + ": line pair above flag");
    bool above = true;
    for (int j = 0; j < SCH_ABOVE_COLS; ++j) {
      const int x = t.x0 + SCH_ABOVE_FIRST + j;
      const bool inside = t.block_row > 0 && x >= 0 && x < t.width;
      above &= t.above_inside[j] == int(inside);
      for (int line = 0; line < 2; ++line) {
        int want[3] = {0, 0, 0};
        if (inside) {
          const BlockInfo& up = *by_slice[size_t(t.slice)][size_t((t.block_row - 1) * per_row + x / 8)];
          recon_sample(up.recon[8 * line + x % 8], want);
        }
        for (int c = 0; c < 3; ++c) above &= t.above[line][c][j] == want[c];
      }
    }
    check.expect(above, where + ": line pair above");

    // Each candidate on its own
    int colors = 1;
    for (int i = 1; i < 16 && colors <= 2; ++i) {
      bool seen = false;
      for (int j = 0; j < i && !seen; ++j)
        seen = t.source[0][i] == t.source[0][j] && t.source[1][i] == t.source[1][j] &&
               t.source[2][i] == t.source[2][j];
      colors += !seen;
    }
    const bool qualifies = colors <= 2;
    const bool offer[5] = {(mask & SCH_MASK_TRANSFORM) != 0, (mask & SCH_MASK_DPCM) != 0,
                           (mask & SCH_MASK_BP) && t.block_row > 0, true, qualifies};
    for (int m = 0; m < 5; ++m) {
      const SchTraceMode& cand = t.mode[m];
      const std::string what = where + text(" mode %d", m);
      if (!check.expect(cand.offered == int(offer[m]), what + ": offered")) continue;
      if (!cand.offered) continue;
      int rec[3][16];
      int64_t dist = 0;
      bool bound = true;
      for (int i = 0; i < 16; ++i) {
        int r[3];
        recon_sample(cand.recon[i], r);
        for (int c = 0; c < 3; ++c) {
          rec[c][i] = r[c];
          const int e = t.source[c][i] - r[c];
          dist += int64_t(c == 0 ? 12 : (c == 1 ? 2 : 3)) * e * e;
        }
      }
      check.expect(dist == cand.dist, what + text(": distortion %lld, recomputed %lld",
                                                  (long long)cand.dist, (long long)dist));
      int header = 0;
      int groups = 0;
      bool lengths = true;
      if (m <= SCH_MODE_BP) {
        header = m == SCH_MODE_BP ? 7 : 2;
        for (int c = 0; c < 3; ++c)
          for (int g = 0; g < 4; ++g) {
            int len = 0;
            for (int j = 0; j < 4; ++j) len += rice_bits(cand.levels[c][4 * g + j], t.k_in[c][g], cfg.depth);
            lengths &= len == cand.group_bits[c][g];
            groups += len;
          }
        BlockInfo as_block = info;
        as_block.mode = m;
        as_block.block_qp = t.qp_rc;
        for (int c = 0; c < 3; ++c)
          for (int i = 0; i < 16; ++i)
            bound &= std::abs(t.source[c][i] - rec[c][i]) <= error_bound(as_block, c, rate);
      } else if (m == SCH_MODE_MIDPOINT) {
        header = 3;
        for (int c = 0; c < 3; ++c) {
          const int bits = midpoint_bits(rate, c);
          const int offset = c == 0 ? 0 : 1 << cfg.depth;
          for (int g = 0; g < 4; ++g) lengths &= cand.group_bits[c][g] == 4 * bits;
          for (int i = 0; i < 16; ++i)
            lengths &= cand.levels[c][i] == (t.source[c][i] + offset) >> (comp_width(cfg.depth, c) - bits);
          groups += 16 * bits;
        }
      } else {
        header = cand.two_color ? 20 : 4;
        for (int c = 0; c < 3; ++c) {
          const int offset = c == 0 ? 0 : 1 << cfg.depth;
          lengths &= cand.levels[c][0] - offset == t.source[c][0];
          for (int i = 0; i < 16; ++i) {
            const bool one = cand.two_color && ((cand.map >> i) & 1);
            lengths &= t.source[c][i] == cand.levels[c][one ? 1 : 0] - offset;
          }
          lengths &= cand.group_bits[c][0] == comp_width(cfg.depth, c) * (cand.two_color ? 2 : 1);
          groups += cand.group_bits[c][0];
        }
        lengths &= (cand.map & 1) == 0;
      }
      check.expect(lengths && cand.header_bits == header && cand.bits == header + groups,
                   what + text(": levels and lengths, cost %d", cand.bits));
      check.expect(bound, what + ": reconstruction outside the error bound of QPrc");

      // Rules 1 to 3
      bool allow = !qualifies || cand.dist == 0;
      allow &= used + cand.bits + long(rf) * (t.nb - t.n - 1) + tail <= budget;
      if (m <= SCH_MODE_BP) allow &= cand.bits <= cap_bits(cfg.depth, cfg.bpp, t.qp_rc);
      check.expect(cand.allowed == int(allow), what + text(": allowed %d, rules give %d",
                                                           cand.allowed, int(allow)));
    }

    // Rule 4
    int best = -1;
    int64_t best_cost = 0;
    for (int m : kTieOrder) {
      const SchTraceMode& cand = t.mode[m];
      if (!cand.allowed) continue;
      const int64_t cost = 16 * cand.dist + int64_t(t.lambda) * cand.bits;
      if (best < 0 || cost < best_cost) {
        best = m;
        best_cost = cost;
      }
    }
    check.expect(best == t.chosen, where + text(": lowest J is mode %d, chosen %d", best, t.chosen));

    // Predictor and offset
    check.expect(t.dpcm_predictor >= 1 && t.dpcm_predictor <= 7 &&
                     (t.block_row > 0 || t.dpcm_predictor == 1) &&
                     (!t.mode[SCH_MODE_DPCM].offered ||
                      t.mode[SCH_MODE_DPCM].param == t.dpcm_predictor),
                 where + ": DPCM predictor");

    // Rate control
    check.expect(t.used_before == used, where + text(": U %d, expected %ld", t.used_before, used));
    used += info.bits;
    fullness = std::max(-32768, std::min(32767, fullness + info.bits - 16 * cfg.bpp));
    int j = 0;
    for (int i = 1; i < 16; ++i) j += fullness >= cfg.th[i];
    const int qp_next = std::min(int(cfg.qp[j]), qp_max);
    check.expect(t.fullness == fullness && t.qp_after8 == qp_next,
                 where + text(": F %d QP %d, expected F %d QP %d", t.fullness, t.qp_after8,
                              fullness, qp_next));
    const auto& list = by_slice[size_t(t.slice)];
    if (size_t(t.n) + 8 < list.size())
      check.expect(list[size_t(t.n) + 8]->qp_rc == t.qp_after8, where + ": QP of block n + 8");

    // k in and out
    bool k_ok = true;
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) {
        const int s = c == 0 ? t.qp_rc / 2 : (t.qp_rc + 1) / 2;
        int want = std::max(0, 2 - s);
        if (t.block_row > 0)
          want = trace_of[size_t(t.slice)][size_t(t.n - per_row)]->k_out[c][g];
        k_ok &= t.k_in[c][g] == want;
        int out = t.k_in[c][g];
        if (t.chosen <= SCH_MODE_BP) {
          const int sum = pick.levels[c][4 * g] + pick.levels[c][4 * g + 1] +
                          pick.levels[c][4 * g + 2] + pick.levels[c][4 * g + 3];
          int length = 0;
          while ((sum >> 2) >> length) ++length;
          out = std::min(cfg.depth + 3, length);
        }
        k_ok &= t.k_out[c][g] == out;
      }
    check.expect(k_ok, where + ": k in or out");
  }

  // Decoder trace
  if (cfg.partial) return;
  Check dec("decoder trace, " + label);
  std::vector<uint32_t> plain_out;
  std::vector<BlockInfo> plain_dec;
  bool overrun = false;
  sch_decode(cfg, mem, plain_out, &plain_dec, &overrun);
  std::vector<uint32_t> out;
  std::vector<BlockInfo> decoded;
  std::vector<SchDecTrace> dtrace;
  bool traced_overrun = false;
  sch_decode_trace(cfg, mem, out, &decoded, &dtrace, &traced_overrun);
  dec.expect(out == plain_out && !overrun && !traced_overrun, "decoded frame differs from sch_decode");
  same = decoded.size() == plain_dec.size();
  for (size_t i = 0; same && i < decoded.size(); ++i) same = same_info(decoded[i], plain_dec[i]);
  dec.expect(same, "BlockInfo differs from sch_decode");
  if (!dec.expect(dtrace.size() == trace.size(),
                  text("%zu decoder entries for %zu blocks", dtrace.size(), trace.size())))
    return;
  for (size_t i = 0; i < dtrace.size(); ++i) {
    const SchDecTrace& d = dtrace[i];
    const SchEncTrace& e = trace[i];
    const std::string where = text("slice %d block %d", d.slice, d.n);
    bool match = d.slice == e.slice && d.slice_row == e.slice_row && d.slice_col == e.slice_col &&
                 d.n == e.n && d.block_row == e.block_row && d.x0 == e.x0 && d.width == e.width;
    if (!dec.expect(match, where + ": order differs from the encoder trace")) return;
    const SchTraceMode& pick = e.mode[e.chosen];
    const BlockInfo& info = *by_slice[size_t(e.slice)][size_t(e.n)];
    match = d.mode == e.chosen && d.two_color == pick.two_color && d.map == pick.map &&
            d.param == info.param && d.qp_rc == e.qp_rc && d.block_qp == info.block_qp &&
            d.bits == info.bits && d.header_bits == info.header_bits;
    for (int c = 0; c < 3; ++c) {
      for (int g = 0; g < 4; ++g)
        match &= d.k_in[c][g] == e.k_in[c][g] && d.group_bits[c][g] == info.group_bits[c][g];
      for (int p = 0; p < 16; ++p) match &= d.levels[c][p] == pick.levels[c][p];
    }
    for (int p = 0; p < 16; ++p) match &= d.recon[p] == info.recon[p];
    dec.expect(match, where + ": decoder entry differs from the encoder's choice");
  }
}

void test_trace() {
  for (const Rate& rate : kRates) {
    const int height = sch_min_slice_h(64, rate.depth, rate.bpp) * 2;
    SchConfig cfg = make_config(rate, 232, 2 * height, 64, height);
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, rate.depth, kMixed, 31);
    check_trace(cfg, frame, text("narrow slices at %d bpp", rate.bpp));
  }
  {
    SchConfig cfg = make_config(kRates[1], 384, 64, 128, 16);
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, 8, kPhoto, 32);
    check_trace(cfg, frame, "photo at 8 bpp");
    cfg.partial = true;
    cfg.win_col0 = 1;
    cfg.win_col1 = 2;
    cfg.win_row0 = 1;
    cfg.win_row1 = 2;
    check_trace(cfg, frame, "partial update at 8 bpp");
  }
  {
    SchConfig cfg = make_config(kRates[1], 256, 32, 128, 16);
    cfg.mode_mask = SCH_MASK_BP | SCH_MASK_MIDPOINT | SCH_MASK_FLAT;
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, 8, kGraphic, 13);
    check_trace(cfg, frame, "block prediction only");
  }
  {
    SchConfig cfg = make_config(kRates[2], 256, 32, 128, 16);
    const Frame frame = make_frame(cfg.frame_w, cfg.frame_h, 10, kNoise, 33);
    check_trace(cfg, frame, "noise at 10 bpp");
  }
}

}  // namespace

int main(int argc, char** argv) {
  const bool quick = argc > 1 && std::string(argv[1]) == "--quick";
  test_colour();
  test_tables();
  test_config();
  test_slot_model();
  test_flat();
  test_extremes();
  test_mode_mask();
  test_no_bp_decoder();
  test_choices();
  test_rate_control();
  test_last_block_edge();
  test_alone();
  test_corrupt();
  test_partial();
  test_noise();
  test_trace();
  if (!quick) {
    test_roundtrip();
    test_threads();
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  if (known) std::printf("%d known issues, not counted as failures\n", known);
  return failed ? 1 : 0;
}
