// =============================================================================
// sch_model.cpp : bit-exact encoder and decoder of the slice format
// =============================================================================

#include "sch_model.h"

#include <algorithm>
#include <atomic>
#include <cstdlib>
#include <exception>
#include <limits>
#include <thread>

namespace {

// -----------------------------------------------------------------------------
// Constants and derived format
// -----------------------------------------------------------------------------

constexpr int kQcap      = 8;
constexpr int kHeaderMax = 20;
constexpr int kMfA       = 23170;
constexpr int kMfB       = 14654;
constexpr int kDeadzone  = 21845;
constexpr int kSubH      = 0;

struct Format {
  int depth;
  int bpp;
  int qp_max;
  int width[3];
  int low[3];
  int high[3];
  int mid[3];
  int offset[3];
  int mid_bits[3];
  int wm;
  int group_max;
  int mid_cost;
  int two_color_cost;
  int rf;
  int tail;
  int budget;
  int ns;
  int slice_bytes;
  int block_budget;
  int cap_low_qp;     // cost cap at QPrc <= N - 2
  int cap_high_qp;    // cost cap above
};

bool rate_valid(int depth, int bpp) {
  return (depth == 8 && (bpp == 6 || bpp == 8)) || (depth == 10 && bpp == 10);
}

void midpoint_bits(int depth, int bpp, int bits[3]) {
  bits[0] = bits[1] = bits[2] = 0;
  if (depth == 8 && bpp == 6) {
    bits[0] = 2;
    bits[1] = 1;
    bits[2] = 1;
  } else if (depth == 8 && bpp == 8) {
    bits[0] = 3;
    bits[1] = 1;
    bits[2] = 2;
  } else if (depth == 10 && bpp == 10) {
    bits[0] = 4;
    bits[1] = 1;
    bits[2] = 2;
  }
}

Format make_format(const SchConfig& cfg) {
  Format f{};
  const int n = cfg.depth;
  f.depth = n;
  f.bpp = cfg.bpp;
  f.qp_max = 2 * n - 1;
  for (int c = 0; c < 3; ++c) {
    f.width[c] = c == 0 ? n : n + 1;
    f.low[c] = c == 0 ? 0 : -((1 << n) - 1);
    f.high[c] = (1 << n) - 1;
    f.mid[c] = c == 0 ? 1 << (n - 1) : 0;
    f.offset[c] = c == 0 ? 0 : 1 << n;
  }
  midpoint_bits(n, cfg.bpp, f.mid_bits);
  f.wm = n + 4;
  f.group_max = 4 * (kQcap + f.wm);
  f.mid_cost = 3 + 16 * (f.mid_bits[0] + f.mid_bits[1] + f.mid_bits[2]);
  f.two_color_cost = 3 + 1 + 16 + 2 * (3 * n + 2);
  f.rf = std::max(f.mid_cost, f.two_color_cost);
  f.tail = (kHeaderMax + 47) + 3 * (f.group_max + 47) + 47;
  f.budget = cfg.slice_w * cfg.slice_h * cfg.bpp;
  f.ns = f.budget / 48;
  f.slice_bytes = 16 * ((f.budget + 127) / 128);
  f.block_budget = 16 * cfg.bpp;
  f.cap_low_qp = 16 * (3 * n + 2);
  f.cap_high_qp = 3 * f.block_budget;
  return f;
}

int cost_cap(const Format& fmt, int qp) {
  return qp <= fmt.depth - 2 ? fmt.cap_low_qp : fmt.cap_high_qp;
}

int clamp_int(int v, int low, int high) {
  return v < low ? low : (v > high ? high : v);
}

int shift_of(int comp, int qp) {
  return comp == 0 ? qp / 2 : (qp + 1) / 2;
}

bool adaptive_mode(int mode) {
  return mode == SCH_MODE_TRANSFORM || mode == SCH_MODE_DPCM ||
         mode == SCH_MODE_BP;
}

int bit_length(uint32_t v) {
  int len = 0;
  while (v) {
    ++len;
    v >>= 1;
  }
  return len;
}

int to_unsigned_level(int q) {
  return q >= 0 ? 2 * q : -2 * q - 1;
}

int to_signed_level(int m) {
  return (m & 1) ? -((m + 1) >> 1) : m >> 1;
}

int rice_length(int m, int k, int wm) {
  return (m >> k) < kQcap ? (m >> k) + 1 + k : kQcap + wm;
}

// -----------------------------------------------------------------------------
// Bit buffers
// -----------------------------------------------------------------------------

class BitWriter {
 public:
  // Fields are at most 32 bits, so one field spans at most two words.
  void put(uint32_t value, int count) {
    if (count == 0) return;
    const int pos = bits_ & 63;
    if (pos == 0) words_.push_back(0);
    const uint64_t field = uint64_t(value) & ((1ull << count) - 1);
    words_.back() |= field << pos;
    if (pos + count > 64) words_.push_back(field >> (64 - pos));
    bits_ += count;
  }

  void put_rice(int m, int k, int wm) {
    const int quotient = m >> k;
    if (quotient < kQcap) {
      const uint32_t low = uint32_t(m) & ((1u << k) - 1);
      put(((1u << quotient) - 1) | low << (quotient + 1), quotient + 1 + k);
    } else {
      put(((1u << kQcap) - 1) | uint32_t(m) << kQcap, kQcap + wm);
    }
  }

  int size() const { return bits_; }

  uint64_t word48(int index) const {
    const int64_t start = int64_t(index) * 48;
    const size_t word = size_t(start >> 6);
    const int pos = int(start & 63);
    uint64_t value = 0;
    if (word < words_.size()) value = words_[word] >> pos;
    if (pos > 16 && word + 1 < words_.size())
      value |= words_[word + 1] << (64 - pos);
    return value & ((1ull << 48) - 1);
  }

 private:
  std::vector<uint64_t> words_;
  int bits_ = 0;
};

// Reads a substream from the words the slot model has handed to it. Bits
// past the last assigned word read as zero and flag the overrun.
class BitReader {
 public:
  void add_word(uint64_t word) { words_.push_back(word); }

  uint32_t get(int count) {
    uint32_t value = 0;
    for (int bit = 0; bit < count; ++bit) value |= get_bit() << bit;
    return value;
  }

  uint32_t get_bit() {
    const int64_t word = pos_ / 48;
    const int bit = int(pos_ % 48);
    ++pos_;
    if (word >= int64_t(words_.size())) {
      overrun_ = true;
      return 0;
    }
    return uint32_t(words_[size_t(word)] >> bit) & 1u;
  }

  int get_rice(int k, int wm) {
    int quotient = 0;
    while (quotient < kQcap && get_bit()) ++quotient;
    if (quotient == kQcap) return int(get(wm));
    return (quotient << k) | int(get(k));
  }

  int64_t position() const { return pos_; }
  bool overrun() const { return overrun_; }

 private:
  std::vector<uint64_t> words_;
  int64_t pos_ = 0;
  bool overrun_ = false;
};

// -----------------------------------------------------------------------------
// Slot model
// -----------------------------------------------------------------------------

struct StepLengths {
  int len[4][4];  // [step][substream]
};

class SlotModel {
 public:
  SlotModel(int ns, int group_max) : ns_(ns) {
    limit_[0] = kHeaderMax;
    limit_[1] = limit_[2] = limit_[3] = group_max;
  }

  // Assigns slots before a step and returns them in order of assignment.
  template <typename Assign>
  void visit(int step, Assign assign) {
    for (int sub = step == 0 ? 0 : 1; sub < 4; ++sub) {
      while (fill_[sub] < limit_[sub] && next_ < ns_) {
        assign(next_, sub, words_[sub]);
        ++words_[sub];
        ++next_;
        fill_[sub] += 48;
      }
      max_fill_[sub] = std::max(max_fill_[sub], fill_[sub]);
    }
  }

  bool consume(int step, const int len[4]) {
    bool short_of_bits = false;
    for (int sub = step == 0 ? 0 : 1; sub < 4; ++sub) {
      if (fill_[sub] < len[sub]) short_of_bits = true;
      fill_[sub] -= len[sub];
    }
    return !short_of_bits;
  }

  int next() const { return next_; }
  int max_fill(int sub) const { return max_fill_[sub]; }

 private:
  int ns_;
  int limit_[4];
  int fill_[4] = {0, 0, 0, 0};
  int words_[4] = {0, 0, 0, 0};
  int max_fill_[4] = {0, 0, 0, 0};
  int next_ = 0;
};

// -----------------------------------------------------------------------------
// Slice context
// -----------------------------------------------------------------------------

struct Block {
  int mode = SCH_MODE_MIDPOINT;
  int flag = 0;
  int param = 0;
  uint32_t map = 0;
  int code[3][16] = {};
  int rec[3][16] = {};
  int header_bits = 0;
  int group_bits[3][4] = {};
  int bits = 0;
  int64_t dist = 0;
};

class Slice {
 public:
  Slice(const Format& fmt, const SchConfig& cfg, int width)
      : fmt_(fmt), cfg_(cfg), width_(width), height_(cfg.slice_h) {
    blocks_per_row_ = width / 8;
    nb_ = blocks_per_row_ * (height_ / 2);
    for (int c = 0; c < 3; ++c) plane_[c].assign(size_t(width_) * height_, 0);
    k_.assign(size_t(blocks_per_row_) * 12, 0);
    fullness_.reserve(size_t(nb_));
  }

  int nb() const { return nb_; }
  int width() const { return width_; }

  // Rate control
  void start_block(int n) {
    n_ = n;
    row_ = n / blocks_per_row_;
    x0_ = (n % blocks_per_row_) * 8;
    qp_ = n < 8 ? cfg_.qp_init : qp_of_fullness(fullness_[size_t(n - 8)]);
    qp_ = std::min(qp_, fmt_.qp_max);
    for (int c = 0; c < 3; ++c) {
      shift_[c] = shift_of(c, qp_);
      for (int g = 0; g < 4; ++g)
        k_in_[c][g] = row_ == 0 ? std::max(0, 2 - shift_[c])
                                : k_[size_t(x0_ / 8) * 12 + c * 4 + g];
    }
  }

  int qp_of_fullness(int fullness) const {
    int index = 0;
    for (int i = 1; i < 16; ++i)
      if (fullness >= cfg_.th[i]) ++index;
    return std::min(int(cfg_.qp[index]), fmt_.qp_max);
  }

  void finish_block(const Block& block) {
    const int y0 = 2 * row_;
    for (int c = 0; c < 3; ++c)
      for (int i = 0; i < 16; ++i)
        plane_[c][size_t(y0 + (i >> 3)) * width_ + x0_ + (i & 7)] =
            block.rec[c][i];

    const bool adaptive = adaptive_mode(block.mode);
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) {
        int k = k_in_[c][g];
        if (adaptive) {
          uint32_t sum = 0;
          for (int j = 0; j < 4; ++j) sum += uint32_t(block.code[c][4 * g + j]);
          k = std::min(fmt_.depth + 3, bit_length(sum >> 2));
        }
        k_[size_t(x0_ / 8) * 12 + c * 4 + g] = k;
      }

    const int previous = fullness_.empty() ? fmt_.tail : fullness_.back();
    fullness_.push_back(clamp_int(previous + block.bits - fmt_.block_budget,
                                  -32768, 32767));
    used_ += block.bits;
  }

  int row() const { return row_; }
  int x0() const { return x0_; }
  int qp() const { return qp_; }
  int shift(int c) const { return shift_[c]; }
  int k_in(int c, int g) const { return k_in_[c][g]; }
  int used() const { return used_; }
  int n() const { return n_; }
  int fullness() const { return fullness_.back(); }
  int k_stored(int c, int g) const {
    return k_[size_t(x0_ / 8) * 12 + c * 4 + g];
  }

  int at(int c, int y, int x) const {
    return plane_[c][size_t(y) * width_ + x];
  }

  int clamp_c(int c, int v) const {
    return clamp_int(v, fmt_.low[c], fmt_.high[c]);
  }

  // Transform prediction of half h
  int half_prediction(int c, int h) const {
    if (row_ == 0) return fmt_.mid[c];
    int sum = 0;
    for (int j = 0; j < 4; ++j) sum += at(c, 2 * row_ - 1, x0_ + 4 * h + j);
    return (sum + 2) >> 2;
  }

  int predict(int c, int k, int a, int b, int cc) const {
    int p = 0;
    switch (k) {
      case 1: p = a; break;
      case 2: p = b; break;
      case 3: p = cc; break;
      case 4: p = a + b - cc; break;
      case 5: p = a + ((b - cc) >> 1); break;
      case 6: p = b + ((a - cc) >> 1); break;
      default: p = (a + b) >> 1; break;
    }
    return clamp_c(c, p);
  }

  int dpcm_predictor() const {
    if (row_ == 0) return 1;
    int64_t best_cost = std::numeric_limits<int64_t>::max();
    int best = 1;
    const int y0 = 2 * row_ - 2;
    for (int k = 1; k <= 7; ++k) {
      int64_t cost = 0;
      for (int j = 0; j < 8; ++j) {
        const int x = x0_ + j;
        const int b = at(0, y0, x);
        const int a = x == 0 ? b : at(0, y0 + 1, x - 1);
        const int cc = x == 0 ? b : at(0, y0, x - 1);
        cost += std::abs(predict(0, k, a, b, cc) - at(0, y0 + 1, x));
      }
      if (cost < best_cost) {
        best_cost = cost;
        best = k;
      }
    }
    return best;
  }

  // Runs DPCM over the block. With src the levels are chosen, otherwise
  // the levels in code are used.
  void dpcm(int k, const int (*src)[16], Block& block) const {
    const int y0 = 2 * row_;
    for (int c = 0; c < 3; ++c) {
      const int s = shift_[c];
      const int half = s > 0 ? 1 << (s - 1) : 0;
      int* rec = block.rec[c];
      for (int i = 0; i < 16; ++i) {
        const int line = i >> 3;
        const int j = i & 7;
        const int x = x0_ + j;
        int b = 0;
        int a = 0;
        int cc = 0;
        if (line == 0)
          b = row_ == 0 ? fmt_.mid[c] : at(c, y0 - 1, x);
        else
          b = rec[j];
        if (x == 0) {
          a = b;
          cc = b;
        } else {
          a = j == 0 ? at(c, y0 + line, x - 1) : rec[8 * line + j - 1];
          if (line == 0)
            cc = row_ == 0 ? b : at(c, y0 - 1, x - 1);
          else
            cc = j == 0 ? at(c, y0, x - 1) : rec[j - 1];
        }
        const int pred = predict(c, k, a, b, cc);
        int q = 0;
        if (src) {
          const int e = src[c][i] - pred;
          q = (std::abs(e) + half) >> s;
          if (e < 0) q = -q;
          block.code[c][i] = to_unsigned_level(q);
        } else {
          q = to_signed_level(block.code[c][i]);
        }
        rec[i] = clamp_c(c, pred + q * (1 << s));
      }
    }
  }

  // Block-prediction reference, clamped to the slice for a decoder
  void bp_reference(int offset, int ref[3][16]) const {
    for (int c = 0; c < 3; ++c)
      for (int i = 0; i < 16; ++i) {
        if (row_ == 0) {
          ref[c][i] = fmt_.mid[c];
          continue;
        }
        const int x = clamp_int(x0_ + (i & 7) + offset, 0, width_ - 1);
        ref[c][i] = at(c, 2 * row_ - 2 + (i >> 3), x);
      }
  }

  int bp_search(const int src[3][16]) const {
    const int first = std::max(-16, -x0_);
    const int last = std::min(15, width_ - 8 - x0_);
    int sad[32] = {};
    for (int c = 0; c < 3; ++c)
      for (int line = 0; line < 2; ++line) {
        const int* ref = &plane_[c][size_t(2 * row_ - 2 + line) * width_ + x0_];
        const int* own = &src[c][8 * line];
        for (int offset = first; offset <= last; ++offset) {
          int sum = 0;
          for (int j = 0; j < 8; ++j) sum += std::abs(own[j] - ref[j + offset]);
          sad[offset + 16] += sum;
        }
      }

    // Rising |o| with the negative offset first
    int best = 0;
    for (int magnitude = 1; magnitude <= 16; ++magnitude)
      for (int offset : {-magnitude, magnitude})
        if (offset >= first && offset <= last &&
            sad[offset + 16] < sad[best + 16])
          best = offset;
    return best;
  }

  void residual(const int ref[3][16], const int (*src)[16],
                Block& block) const {
    for (int c = 0; c < 3; ++c) {
      const int s = shift_[c];
      const int half = s > 0 ? 1 << (s - 1) : 0;
      for (int i = 0; i < 16; ++i) {
        int q = 0;
        if (src) {
          const int e = src[c][i] - ref[c][i];
          q = (std::abs(e) + half) >> s;
          if (e < 0) q = -q;
          block.code[c][i] = to_unsigned_level(q);
        } else {
          q = to_signed_level(block.code[c][i]);
        }
        block.rec[c][i] = clamp_c(c, ref[c][i] + q * (1 << s));
      }
    }
  }

  // Transform levels are stored per group in the order S(h0), S(h1),
  // D(h0), D(h1).
  void transform_forward(const int src[3][16], Block& block) const {
    for (int c = 0; c < 3; ++c) {
      const int s = shift_[c];
      for (int h = 0; h < 2; ++h) {
        const int pred = half_prediction(c, h);
        int64_t t[2][4];
        for (int line = 0; line < 2; ++line) {
          const int* x = &src[c][8 * line + 4 * h];
          const int64_t r0 = x[0] - pred;
          const int64_t r1 = x[1] - pred;
          const int64_t r2 = x[2] - pred;
          const int64_t r3 = x[3] - pred;
          t[line][0] = r0 + r1 + r2 + r3;
          t[line][1] = 2 * r0 + r1 - r2 - 2 * r3;
          t[line][2] = r0 - r1 - r2 + r3;
          t[line][3] = r0 - 2 * r1 + 2 * r2 - r3;
        }
        for (int j = 0; j < 4; ++j) {
          const int64_t mf = (j & 1) ? kMfB : kMfA;
          const int64_t coef[2] = {t[0][j] + t[1][j], t[0][j] - t[1][j]};
          for (int d = 0; d < 2; ++d) {
            const int64_t magnitude =
                (std::abs(coef[d]) * mf + (int64_t(kDeadzone) << s)) >>
                (16 + s);
            const int level = int(coef[d] < 0 ? -magnitude : magnitude);
            block.code[c][4 * j + 2 * d + h] = to_unsigned_level(level);
          }
        }
      }
    }
  }

  void transform_inverse(Block& block) const {
    for (int c = 0; c < 3; ++c) {
      const int s = shift_[c];
      for (int h = 0; h < 2; ++h) {
        const int pred = half_prediction(c, h);
        int64_t v[2][4];
        for (int j = 0; j < 4; ++j) {
          const int64_t mf = (j & 1) ? kMfB : kMfA;
          for (int d = 0; d < 2; ++d)
            v[d][j] = int64_t(to_signed_level(block.code[c][4 * j + 2 * d + h])) *
                      mf * (int64_t(1) << s);
        }
        for (int line = 0; line < 2; ++line) {
          int64_t a[4];
          for (int j = 0; j < 4; ++j)
            a[j] = line == 0 ? v[0][j] + v[1][j] : v[0][j] - v[1][j];
          const int64_t x[4] = {a[0] + 2 * a[1] + a[2] + a[3],
                                a[0] + a[1] - a[2] - 2 * a[3],
                                a[0] - a[1] - a[2] + 2 * a[3],
                                a[0] - 2 * a[1] + a[2] - a[3]};
          for (int j = 0; j < 4; ++j) {
            const int64_t value = pred + ((x[j] + 32768) >> 16);
            const int64_t clamped =
                std::min<int64_t>(std::max<int64_t>(value, fmt_.low[c]),
                                  fmt_.high[c]);
            block.rec[c][8 * line + 4 * h + j] = int(clamped);
          }
        }
      }
    }
  }

  void midpoint_recon(Block& block) const {
    for (int c = 0; c < 3; ++c) {
      const int sh = fmt_.width[c] - fmt_.mid_bits[c];
      for (int i = 0; i < 16; ++i)
        block.rec[c][i] = clamp_c(
            c, (block.code[c][i] << sh) + (1 << (sh - 1)) - fmt_.offset[c]);
    }
  }

  void flat_recon(Block& block) const {
    for (int c = 0; c < 3; ++c) {
      const int color0 = clamp_c(c, block.code[c][0] - fmt_.offset[c]);
      const int color1 = clamp_c(c, block.code[c][1] - fmt_.offset[c]);
      for (int i = 0; i < 16; ++i)
        block.rec[c][i] =
            (block.flag && ((block.map >> i) & 1)) ? color1 : color0;
    }
  }

  // Cost of the component groups
  void group_lengths(Block& block) const {
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) {
        int len = 0;
        switch (block.mode) {
          case SCH_MODE_MIDPOINT: len = 4 * fmt_.mid_bits[c]; break;
          case SCH_MODE_FLAT:
            len = g == 0 ? fmt_.width[c] * (block.flag ? 2 : 1) : 0;
            break;
          default:
            for (int j = 0; j < 4; ++j)
              len += rice_length(block.code[c][4 * g + j], k_in_[c][g],
                                 fmt_.wm);
            break;
        }
        block.group_bits[c][g] = len;
      }
    switch (block.mode) {
      case SCH_MODE_TRANSFORM:
      case SCH_MODE_DPCM: block.header_bits = 2; break;
      case SCH_MODE_BP: block.header_bits = 7; break;
      case SCH_MODE_MIDPOINT: block.header_bits = 3; break;
      default: block.header_bits = block.flag ? 20 : 4; break;
    }
    block.bits = block.header_bits;
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) block.bits += block.group_bits[c][g];
  }

 private:
  const Format& fmt_;
  const SchConfig& cfg_;
  int width_;
  int height_;
  int blocks_per_row_;
  int nb_;
  std::vector<int> plane_[3];
  std::vector<int> k_;
  std::vector<int> fullness_;
  int n_ = 0;
  int row_ = 0;
  int x0_ = 0;
  int qp_ = 0;
  int shift_[3] = {0, 0, 0};
  int k_in_[3][4] = {};
  int used_ = 0;
};

}  // namespace

namespace {

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------

// Each component sum stays below 2^31 at 10 bits.
int64_t distortion(const int src[3][16], const int rec[3][16]) {
  static const int weight[3] = {12, 2, 3};
  int64_t sum = 0;
  for (int c = 0; c < 3; ++c) {
    int part = 0;
    for (int i = 0; i < 16; ++i) {
      const int e = src[c][i] - rec[c][i];
      part += e * e;
    }
    sum += int64_t(weight[c]) * part;
  }
  return sum;
}

bool flat_block(const Format& fmt, const int src[3][16], Block& block) {
  int second = -1;
  uint32_t map = 0;
  for (int i = 1; i < 16; ++i) {
    const bool same0 = src[0][i] == src[0][0] && src[1][i] == src[1][0] &&
                       src[2][i] == src[2][0];
    if (same0) continue;
    if (second < 0) second = i;
    const bool same1 = src[0][i] == src[0][second] &&
                       src[1][i] == src[1][second] &&
                       src[2][i] == src[2][second];
    if (!same1) return false;
    map |= 1u << i;
  }
  block.mode = SCH_MODE_FLAT;
  block.flag = second >= 0;
  block.map = map;
  for (int c = 0; c < 3; ++c) {
    block.code[c][0] = src[c][0] + fmt.offset[c];
    block.code[c][1] = second >= 0 ? src[c][second] + fmt.offset[c] : 0;
  }
  return true;
}

void write_block(const Format& fmt, const Slice& slice, const Block& block,
                 BitWriter streams[4]) {
  BitWriter& header = streams[kSubH];
  switch (block.mode) {
    case SCH_MODE_TRANSFORM:
      header.put(0, 1);
      header.put(0, 1);
      break;
    case SCH_MODE_DPCM:
      header.put(0, 1);
      header.put(1, 1);
      break;
    case SCH_MODE_BP:
      header.put(1, 1);
      header.put(0, 1);
      header.put(uint32_t(block.param + 16), 5);
      break;
    case SCH_MODE_MIDPOINT:
      header.put(1, 1);
      header.put(1, 1);
      header.put(0, 1);
      break;
    default:
      header.put(1, 1);
      header.put(1, 1);
      header.put(1, 1);
      header.put(uint32_t(block.flag), 1);
      if (block.flag) header.put(block.map, 16);
      break;
  }

  for (int c = 0; c < 3; ++c) {
    BitWriter& out = streams[1 + c];
    switch (block.mode) {
      case SCH_MODE_MIDPOINT:
        for (int i = 0; i < 16; ++i)
          out.put(uint32_t(block.code[c][i]), fmt.mid_bits[c]);
        break;
      case SCH_MODE_FLAT:
        out.put(uint32_t(block.code[c][0]), fmt.width[c]);
        if (block.flag) out.put(uint32_t(block.code[c][1]), fmt.width[c]);
        break;
      default:
        for (int i = 0; i < 16; ++i)
          if (block.code[c][i] >> fmt.wm)
            throw std::logic_error("level does not fit the escape code");
        for (int g = 0; g < 4; ++g)
          for (int j = 0; j < 4; ++j)
            out.put_rice(block.code[c][4 * g + j], slice.k_in(c, g), fmt.wm);
        break;
    }
  }
}

void fill_info(const Format& fmt, const Slice& slice, const Block& block,
               int slice_index, BlockInfo& info) {
  info.slice = slice_index;
  info.n = slice.n();
  info.mode = block.mode;
  info.two_color = block.mode == SCH_MODE_FLAT ? block.flag : 0;
  info.param = block.param;
  info.qp_rc = slice.qp();
  switch (block.mode) {
    case SCH_MODE_MIDPOINT: info.block_qp = fmt.qp_max; break;
    case SCH_MODE_FLAT: info.block_qp = -1; break;
    default: info.block_qp = slice.qp(); break;
  }
  info.bits = block.bits;
  info.header_bits = block.header_bits;
  for (int c = 0; c < 3; ++c)
    for (int g = 0; g < 4; ++g) info.group_bits[c][g] = block.group_bits[c][g];
  for (int i = 0; i < 16; ++i)
    info.recon[i] =
        sch_pack_ycocg(block.rec[0][i], block.rec[1][i], block.rec[2][i]);
}

void step_lengths(const BlockInfo& info, int len[4][4]) {
  for (int g = 0; g < 4; ++g) {
    len[g][0] = g == 0 ? info.header_bits : 0;
    for (int c = 0; c < 3; ++c) len[g][1 + c] = info.group_bits[c][g];
  }
}

void put_slot(uint8_t* out, int slot, uint64_t word) {
  for (int byte = 0; byte < 6; ++byte)
    out[6 * slot + byte] = uint8_t(word >> (8 * byte));
}

// -----------------------------------------------------------------------------
// Block traces
// -----------------------------------------------------------------------------

const int kTieMode[5] = {SCH_MODE_FLAT, SCH_MODE_TRANSFORM, SCH_MODE_DPCM,
                         SCH_MODE_BP, SCH_MODE_MIDPOINT};

void trace_levels(const Block& block, int levels[3][16], uint32_t recon[16]) {
  for (int c = 0; c < 3; ++c)
    for (int i = 0; i < 16; ++i) levels[c][i] = block.code[c][i];
  if (block.mode == SCH_MODE_FLAT)
    for (int c = 0; c < 3; ++c)
      for (int i = block.flag ? 2 : 1; i < 16; ++i) levels[c][i] = 0;
  for (int i = 0; i < 16; ++i)
    recon[i] =
        sch_pack_ycocg(block.rec[0][i], block.rec[1][i], block.rec[2][i]);
}

// Entry fields known before the block updates the slice
void trace_before(const SchConfig& cfg, const Slice& slice, int slice_index,
                  const int src[3][16], const Block candidate[5],
                  const bool offered[5], const bool allowed[5], int chosen,
                  SchEncTrace& trace) {
  const int spr = sch_spr(cfg);
  trace.slice = slice_index;
  trace.slice_row = slice_index / spr;
  trace.slice_col = slice_index % spr;
  trace.n = slice.n();
  trace.nb = slice.nb();
  trace.block_row = slice.row();
  trace.x0 = slice.x0();
  trace.width = slice.width();
  trace.qp_rc = slice.qp();
  trace.lambda = cfg.lambda[slice.qp()];
  for (int c = 0; c < 3; ++c)
    for (int g = 0; g < 4; ++g) trace.k_in[c][g] = slice.k_in(c, g);
  trace.dpcm_predictor = slice.dpcm_predictor();

  // Line pair above
  trace.has_above = slice.row() > 0;
  for (int j = 0; j < SCH_ABOVE_COLS; ++j) {
    const int x = slice.x0() + SCH_ABOVE_FIRST + j;
    const bool inside = trace.has_above && x >= 0 && x < slice.width();
    trace.above_inside[j] = inside;
    for (int line = 0; line < 2; ++line)
      for (int c = 0; c < 3; ++c)
        trace.above[line][c][j] =
            inside ? slice.at(c, 2 * slice.row() - 2 + line, x) : 0;
  }
  for (int c = 0; c < 3; ++c)
    for (int i = 0; i < 16; ++i) trace.source[c][i] = src[c][i];

  // Candidates in SchMode order
  for (int m = 0; m < 5; ++m) {
    SchTraceMode& out = trace.mode[kTieMode[m]];
    out = SchTraceMode{};
    if (!offered[m]) continue;
    const Block& block = candidate[m];
    out.offered = 1;
    out.allowed = allowed[m];
    out.param = block.param;
    out.two_color = block.mode == SCH_MODE_FLAT ? block.flag : 0;
    out.map = block.map;
    trace_levels(block, out.levels, out.recon);
    out.header_bits = block.header_bits;
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) out.group_bits[c][g] = block.group_bits[c][g];
    out.bits = block.bits;
    out.dist = block.dist;
  }
  trace.chosen = chosen;
  trace.used_before = slice.used();
}

void trace_after(const Slice& slice, SchEncTrace& trace) {
  trace.fullness = slice.fullness();
  trace.qp_after8 = slice.qp_of_fullness(slice.fullness());
  for (int c = 0; c < 3; ++c)
    for (int g = 0; g < 4; ++g) trace.k_out[c][g] = slice.k_stored(c, g);
}

// Gathers per-slice entries into the hardware's coding order: block rows in
// raster order over the slice rows and columns given.
template <typename Entry>
void coding_order(const SchConfig& cfg, int row0, int row1, int col0, int col1,
                  std::vector<std::vector<Entry>>& parts,
                  std::vector<Entry>& out) {
  out.clear();
  const int cols = col1 - col0 + 1;
  size_t total = 0;
  for (const auto& part : parts) total += part.size();
  out.reserve(total);
  for (int row = row0; row <= row1; ++row)
    for (int block_row = 0; block_row < cfg.slice_h / 2; ++block_row)
      for (int col = col0; col <= col1; ++col) {
        const auto& part = parts[size_t((row - row0) * cols + col - col0)];
        const size_t per_row = size_t(sch_slice_width(cfg, col) / 8);
        for (size_t j = 0; j < per_row; ++j)
          out.push_back(part[size_t(block_row) * per_row + j]);
      }
  parts.clear();
}

// Encodes one slice from its YCoCg planes into slice_bytes bytes at out.
void encode_slice(const Format& fmt, const SchConfig& cfg, int width,
                  const std::vector<int> planes[3], int slice_index,
                  uint8_t* out, std::vector<BlockInfo>* infos,
                  std::vector<SchEncTrace>* traces) {
  Slice slice(fmt, cfg, width);
  BitWriter streams[4];
  std::vector<BlockInfo> local(size_t(slice.nb()));
  if (traces) traces->assign(size_t(slice.nb()), SchEncTrace{});
  unsigned mask = cfg.mode_mask | SCH_MASK_MIDPOINT | SCH_MASK_FLAT;
  if (!cfg.has_bp) mask &= ~SCH_MASK_BP;

  // Every candidate builder writes all the fields it uses, so the
  // candidates are kept across blocks to save clearing them.
  Block candidate[5];
  for (int n = 0; n < slice.nb(); ++n) {
    slice.start_block(n);
    int src[3][16];
    for (int c = 0; c < 3; ++c)
      for (int i = 0; i < 16; ++i)
        src[c][i] = planes[c][size_t(2 * slice.row() + (i >> 3)) * width +
                              slice.x0() + (i & 7)];

    // Candidates in tie order
    for (Block& block : candidate) {
      block.flag = 0;
      block.param = 0;
      block.map = 0;
    }
    bool offered[5] = {false, false, false, false, false};
    offered[0] = flat_block(fmt, src, candidate[0]);
    const bool qualifies = offered[0];
    if (mask & SCH_MASK_TRANSFORM) {
      candidate[1].mode = SCH_MODE_TRANSFORM;
      slice.transform_forward(src, candidate[1]);
      slice.transform_inverse(candidate[1]);
      offered[1] = true;
    }
    if (mask & SCH_MASK_DPCM) {
      candidate[2].mode = SCH_MODE_DPCM;
      candidate[2].param = slice.dpcm_predictor();
      slice.dpcm(candidate[2].param, src, candidate[2]);
      offered[2] = true;
    }
    if ((mask & SCH_MASK_BP) && slice.row() > 0) {
      candidate[3].mode = SCH_MODE_BP;
      candidate[3].param = slice.bp_search(src);
      int ref[3][16];
      slice.bp_reference(candidate[3].param, ref);
      slice.residual(ref, src, candidate[3]);
      offered[3] = true;
    }
    candidate[4].mode = SCH_MODE_MIDPOINT;
    for (int c = 0; c < 3; ++c) {
      const int sh = fmt.width[c] - fmt.mid_bits[c];
      for (int i = 0; i < 16; ++i)
        candidate[4].code[c][i] = (src[c][i] + fmt.offset[c]) >> sh;
    }
    slice.midpoint_recon(candidate[4]);
    offered[4] = true;
    if (qualifies) {
      for (int c = 0; c < 3; ++c)
        for (int i = 0; i < 16; ++i) candidate[0].rec[c][i] = src[c][i];
    }

    // Decision
    const int64_t reserve =
        int64_t(fmt.rf) * (slice.nb() - n - 1) + fmt.tail;
    const int64_t lambda = cfg.lambda[slice.qp()];
    int chosen = -1;
    int64_t best = 0;
    bool allowed[5] = {false, false, false, false, false};
    for (int m = 0; m < 5; ++m) {
      if (!offered[m]) continue;
      Block& block = candidate[m];
      slice.group_lengths(block);
      block.dist = distortion(src, block.rec);
      if (qualifies && block.dist != 0) continue;
      if (slice.used() + block.bits + reserve > fmt.budget) continue;
      if (adaptive_mode(block.mode) && block.bits > cost_cap(fmt, slice.qp()))
        continue;
      allowed[m] = true;
      const int64_t cost = 16 * block.dist + lambda * block.bits;
      if (chosen < 0 || cost < best) {
        chosen = m;
        best = cost;
      }
    }
    if (chosen < 0) throw std::logic_error("no candidate meets the budget");

    const Block& block = candidate[chosen];
    write_block(fmt, slice, block, streams);
    fill_info(fmt, slice, block, slice_index, local[size_t(n)]);
    SchEncTrace* trace = traces ? &(*traces)[size_t(n)] : nullptr;
    if (trace)
      trace_before(cfg, slice, slice_index, src, candidate, offered, allowed,
                   block.mode, *trace);
    slice.finish_block(block);
    if (trace) trace_after(slice, *trace);
  }

  // Slot assignment and packing
  std::fill(out, out + fmt.slice_bytes, uint8_t(0));
  SlotModel slots(fmt.ns, fmt.group_max);
  for (const BlockInfo& info : local) {
    int len[4][4];
    step_lengths(info, len);
    for (int g = 0; g < 4; ++g) {
      slots.visit(g, [&](int slot, int sub, int word) {
        put_slot(out, slot, streams[sub].word48(word));
      });
      if (!slots.consume(g, len[g]))
        throw std::logic_error("substream short of bits in the encoder");
    }
  }

  if (infos) infos->insert(infos->end(), local.begin(), local.end());
}

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------

uint64_t get_slot(const std::vector<uint8_t>& mem, size_t base, int slot) {
  uint64_t word = 0;
  for (int byte = 0; byte < 6; ++byte) {
    const size_t address = base + size_t(6 * slot + byte);
    if (address < mem.size()) word |= uint64_t(mem[address]) << (8 * byte);
  }
  return word;
}

struct DecodeFlags {
  bool overrun = false;
  bool bp_unsupported = false;
};

void decode_slice(const Format& fmt, const SchConfig& cfg, int width,
                  const std::vector<uint8_t>& mem, size_t base,
                  int slice_index, std::vector<int> planes[3],
                  std::vector<BlockInfo>* infos,
                  std::vector<SchDecTrace>* traces, DecodeFlags& flags) {
  Slice slice(fmt, cfg, width);
  if (traces) traces->assign(size_t(slice.nb()), SchDecTrace{});
  BitReader readers[4];
  SlotModel slots(fmt.ns, fmt.group_max);

  for (int n = 0; n < slice.nb(); ++n) {
    slice.start_block(n);
    Block block;

    for (int g = 0; g < 4; ++g) {
      slots.visit(g, [&](int slot, int sub, int) {
        readers[sub].add_word(get_slot(mem, base, slot));
      });
      int len[4] = {0, 0, 0, 0};

      // Header
      if (g == 0) {
        BitReader& header = readers[kSubH];
        const int64_t start = header.position();
        if (!header.get_bit()) {
          block.mode = header.get_bit() ? SCH_MODE_DPCM : SCH_MODE_TRANSFORM;
        } else if (!header.get_bit()) {
          block.mode = SCH_MODE_BP;
          block.param = int(header.get(5)) - 16;
        } else if (!header.get_bit()) {
          block.mode = SCH_MODE_MIDPOINT;
        } else {
          block.mode = SCH_MODE_FLAT;
          block.flag = int(header.get_bit());
          if (block.flag) block.map = header.get(16);
        }
        block.header_bits = int(header.position() - start);
        len[kSubH] = block.header_bits;
      }

      // Component groups
      for (int c = 0; c < 3; ++c) {
        BitReader& in = readers[1 + c];
        const int64_t start = in.position();
        switch (block.mode) {
          case SCH_MODE_MIDPOINT:
            for (int j = 0; j < 4; ++j)
              block.code[c][4 * g + j] = int(in.get(fmt.mid_bits[c]));
            break;
          case SCH_MODE_FLAT:
            if (g == 0) {
              block.code[c][0] = int(in.get(fmt.width[c]));
              if (block.flag) block.code[c][1] = int(in.get(fmt.width[c]));
            }
            break;
          default:
            for (int j = 0; j < 4; ++j)
              block.code[c][4 * g + j] = in.get_rice(slice.k_in(c, g), fmt.wm);
            break;
        }
        block.group_bits[c][g] = int(in.position() - start);
        len[1 + c] = block.group_bits[c][g];
      }
      slots.consume(g, len);
    }

    block.bits = block.header_bits;
    for (int c = 0; c < 3; ++c)
      for (int g = 0; g < 4; ++g) block.bits += block.group_bits[c][g];

    // Reconstruction
    switch (block.mode) {
      case SCH_MODE_TRANSFORM: slice.transform_inverse(block); break;
      case SCH_MODE_DPCM:
        block.param = slice.dpcm_predictor();
        slice.dpcm(block.param, nullptr, block);
        break;
      case SCH_MODE_BP:
        if (cfg.has_bp) {
          int ref[3][16];
          slice.bp_reference(block.param, ref);
          slice.residual(ref, nullptr, block);
        } else {
          flags.bp_unsupported = true;
          for (int c = 0; c < 3; ++c)
            for (int i = 0; i < 16; ++i) block.rec[c][i] = fmt.mid[c];
        }
        break;
      case SCH_MODE_MIDPOINT: slice.midpoint_recon(block); break;
      default: slice.flat_recon(block); break;
    }

    const int x0 = slice.x0();
    const int y0 = 2 * slice.row();
    for (int c = 0; c < 3; ++c)
      for (int i = 0; i < 16; ++i)
        planes[c][size_t(y0 + (i >> 3)) * width + x0 + (i & 7)] =
            block.rec[c][i];

    BlockInfo info;
    fill_info(fmt, slice, block, slice_index, info);
    if (infos) infos->push_back(info);
    if (traces) {
      SchDecTrace& trace = (*traces)[size_t(n)];
      const int spr = sch_spr(cfg);
      trace.slice = slice_index;
      trace.slice_row = slice_index / spr;
      trace.slice_col = slice_index % spr;
      trace.n = n;
      trace.block_row = slice.row();
      trace.x0 = slice.x0();
      trace.width = width;
      trace.mode = block.mode;
      trace.two_color = info.two_color;
      trace.map = block.mode == SCH_MODE_FLAT ? block.map : 0;
      trace.param = block.param;
      trace_levels(block, trace.levels, trace.recon);
      for (int c = 0; c < 3; ++c)
        for (int g = 0; g < 4; ++g) {
          trace.k_in[c][g] = slice.k_in(c, g);
          trace.group_bits[c][g] = block.group_bits[c][g];
        }
      trace.qp_rc = info.qp_rc;
      trace.block_qp = info.block_qp;
      trace.header_bits = block.header_bits;
      trace.bits = block.bits;
    }
    slice.finish_block(block);
  }

  for (const BitReader& reader : readers)
    if (reader.overrun()) flags.overrun = true;
}

// Slices are independent, so they are shared out among threads. Each job
// writes its own memory region and result slot, which keeps the output
// identical to a run in one thread.
template <typename Job>
void run_slices(const SchConfig& cfg, int count, Job job) {
  int threads = cfg.threads;
  if (threads <= 0) threads = int(std::thread::hardware_concurrency());
  threads = std::max(1, std::min({threads, count, 16}));
  if (threads == 1) {
    for (int i = 0; i < count; ++i) job(i);
    return;
  }
  std::atomic<int> next{0};
  std::vector<std::exception_ptr> errors(static_cast<size_t>(threads));
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t)
    pool.emplace_back([&, t] {
      try {
        for (int i = next++; i < count; i = next++) job(i);
      } catch (...) {
        errors[size_t(t)] = std::current_exception();
      }
    });
  for (std::thread& thread : pool) thread.join();
  for (const std::exception_ptr& error : errors)
    if (error) std::rethrow_exception(error);
}

}  // namespace

// -----------------------------------------------------------------------------
// Geometry and configuration
// -----------------------------------------------------------------------------

int sch_spr(const SchConfig& cfg) {
  return cfg.slice_w > 0 ? (cfg.frame_w + cfg.slice_w - 1) / cfg.slice_w : 0;
}

int sch_sr(const SchConfig& cfg) {
  return cfg.slice_h > 0 ? cfg.frame_h / cfg.slice_h : 0;
}

int sch_last_w(const SchConfig& cfg) {
  return cfg.frame_w - (sch_spr(cfg) - 1) * cfg.slice_w;
}

int sch_slice_width(const SchConfig& cfg, int col) {
  return col == sch_spr(cfg) - 1 ? sch_last_w(cfg) : cfg.slice_w;
}

int sch_nb(const SchConfig& cfg, int col) {
  return (sch_slice_width(cfg, col) / 8) * (cfg.slice_h / 2);
}

int sch_budget(const SchConfig& cfg) { return make_format(cfg).budget; }
int sch_slice_bytes(const SchConfig& cfg) { return make_format(cfg).slice_bytes; }
int sch_ns(const SchConfig& cfg) { return make_format(cfg).ns; }
int sch_qp_max(const SchConfig& cfg) { return 2 * cfg.depth - 1; }
int sch_s_c(const SchConfig& cfg) { return 4 * (kQcap + cfg.depth + 4); }
int sch_shift(int comp, int qp) { return shift_of(comp, qp); }

int sch_rf(const SchConfig& cfg) {
  return rate_valid(cfg.depth, cfg.bpp) ? make_format(cfg).rf : 0;
}

int sch_tail(const SchConfig& cfg) { return make_format(cfg).tail; }
int sch_cost_cap(const SchConfig& cfg, int qp) {
  return cost_cap(make_format(cfg), qp);
}

int sch_min_slice_h(int slice_w, int depth, int bpp) {
  if (!rate_valid(depth, bpp) || slice_w < 8) return 0;
  SchConfig cfg;
  cfg.depth = depth;
  cfg.bpp = bpp;
  const Format fmt = make_format(cfg);
  const int gain = 16 * bpp - fmt.rf;
  for (int height = 2; height <= 4096; height += 2)
    if ((slice_w / 8) * (height / 2) * gain >= fmt.tail) return height;
  return 0;
}

bool sch_config_legal(const SchConfig& cfg, std::string* why) {
  auto fail = [&](const char* reason) {
    if (why) *why = reason;
    return false;
  };
  if (cfg.frame_w % 8 != 0 || cfg.frame_w < 64 || cfg.frame_w > 1920)
    return fail("FRAME_W is not a multiple of 8 from 64 to 1920");
  if (cfg.slice_w % 8 != 0 || cfg.slice_w < 64 || cfg.slice_w > 1920)
    return fail("SLICE_W is not a multiple of 8 from 64 to 1920");
  if (cfg.slice_w > cfg.frame_w) return fail("SLICE_W is wider than FRAME_W");
  if (!rate_valid(cfg.depth, cfg.bpp))
    return fail("depth and rate are not a valid combination");
  if (cfg.depth == 10 && !cfg.has_10bit)
    return fail("10-bit samples are not present in the build");
  if (cfg.slice_h % 2 != 0 ||
      cfg.slice_h < sch_min_slice_h(cfg.slice_w, cfg.depth, cfg.bpp))
    return fail("SLICE_H is odd or below the smallest height");
  if (cfg.frame_h % 2 != 0 || cfg.frame_h < 2 || cfg.frame_h > 2160 ||
      cfg.frame_h % cfg.slice_h != 0)
    return fail("FRAME_H is odd, out of range or not a multiple of SLICE_H");
  if (cfg.qp_init < 0 || cfg.qp_init > 2 * cfg.depth - 1)
    return fail("QP_INIT is above QP_MAX");
  if (cfg.partial) {
    if (cfg.win_col0 < 0 || cfg.win_row0 < 0 || cfg.win_col0 > cfg.win_col1 ||
        cfg.win_row0 > cfg.win_row1 || cfg.win_col1 >= sch_spr(cfg) ||
        cfg.win_row1 >= sch_sr(cfg))
      return fail("the window does not lie inside the frame's slices");
  }
  if (why) why->clear();
  return true;
}

// -----------------------------------------------------------------------------
// Samples
// -----------------------------------------------------------------------------

void rgb_to_ycocg(uint32_t rgb, int depth, int& y, int& co, int& cg) {
  const uint32_t mask = depth == 10 ? 0x3FFu : 0xFFu;
  const int r = int(rgb & mask);
  const int g = int((rgb >> 10) & mask);
  const int b = int((rgb >> 20) & mask);
  co = r - b;
  const int t = b + (co >> 1);
  cg = g - t;
  y = t + (cg >> 1);
}

uint32_t ycocg_to_rgb(int y, int co, int cg, int depth) {
  const int high = (1 << depth) - 1;
  const int t = y - (cg >> 1);
  const int g = cg + t;
  const int b = t - (co >> 1);
  const int r = b + co;
  return uint32_t(clamp_int(r, 0, high)) |
         uint32_t(clamp_int(g, 0, high)) << 10 |
         uint32_t(clamp_int(b, 0, high)) << 20;
}

uint32_t sch_pack_ycocg(int y, int co, int cg) {
  return (uint32_t(y) & 0x3FFu) | (uint32_t(co) & 0x7FFu) << 10 |
         (uint32_t(cg) & 0x7FFu) << 21;
}

void sch_unpack_ycocg(uint32_t word, int& y, int& co, int& cg) {
  y = int(word & 0x3FFu);
  co = int((word >> 10) & 0x7FFu);
  cg = int((word >> 21) & 0x7FFu);
  if (co & 0x400) co -= 0x800;
  if (cg & 0x400) cg -= 0x800;
}

// -----------------------------------------------------------------------------
// Slot model
// -----------------------------------------------------------------------------

void sch_slot_model(const SchConfig& cfg, const std::vector<BlockInfo>& blocks,
                    SchSlotTrace* trace) {
  const Format fmt = make_format(cfg);
  SlotModel slots(fmt.ns, fmt.group_max);
  trace->owner.assign(size_t(fmt.ns), -1);
  trace->word.assign(size_t(fmt.ns), -1);
  trace->short_of_bits = false;
  for (const BlockInfo& info : blocks) {
    int len[4][4];
    step_lengths(info, len);
    for (int g = 0; g < 4; ++g) {
      slots.visit(g, [&](int slot, int sub, int word) {
        trace->owner[size_t(slot)] = int8_t(sub);
        trace->word[size_t(slot)] = word;
      });
      if (!slots.consume(g, len[g])) trace->short_of_bits = true;
    }
  }
  trace->used = slots.next();
  for (int sub = 0; sub < 4; ++sub) trace->max_fill[sub] = slots.max_fill(sub);
}

// -----------------------------------------------------------------------------
// Frame encoder and decoder
// -----------------------------------------------------------------------------

void sch_encode(const SchConfig& cfg, const std::vector<uint32_t>& rgb,
                std::vector<uint8_t>& mem, std::vector<BlockInfo>* blocks) {
  sch_encode_trace(cfg, rgb, mem, blocks, nullptr);
}

void sch_encode_trace(const SchConfig& cfg, const std::vector<uint32_t>& rgb,
                      std::vector<uint8_t>& mem,
                      std::vector<BlockInfo>* blocks,
                      std::vector<SchEncTrace>* trace) {
  if (blocks) blocks->clear();
  if (trace) trace->clear();
  if (!sch_config_legal(cfg, nullptr)) return;
  const Format fmt = make_format(cfg);
  const int spr = sch_spr(cfg);
  const int sr = sch_sr(cfg);
  const size_t total = size_t(spr) * sr * fmt.slice_bytes;
  if (mem.size() < total) mem.resize(total, 0);

  const int col0 = cfg.partial ? cfg.win_col0 : 0;
  const int col1 = cfg.partial ? cfg.win_col1 : spr - 1;
  const int row0 = cfg.partial ? cfg.win_row0 : 0;
  const int row1 = cfg.partial ? cfg.win_row1 : sr - 1;
  int in_w = 0;
  for (int col = col0; col <= col1; ++col) in_w += sch_slice_width(cfg, col);
  const int in_h = (row1 - row0 + 1) * cfg.slice_h;
  if (rgb.size() != size_t(in_w) * in_h)
    throw std::invalid_argument("input frame size does not match the window");

  const int cols = col1 - col0 + 1;
  const int count = cols * (row1 - row0 + 1);
  std::vector<std::vector<BlockInfo>> results(static_cast<size_t>(count));
  std::vector<std::vector<SchEncTrace>> traces(trace ? size_t(count) : 0);
  run_slices(cfg, count, [&](int job) {
    const int row = row0 + job / cols;
    const int col = col0 + job % cols;
    const int width = sch_slice_width(cfg, col);
    const int left = (col - col0) * cfg.slice_w;
    const int top = (row - row0) * cfg.slice_h;
    std::vector<int> planes[3];
    for (auto& plane : planes) plane.resize(size_t(width) * cfg.slice_h);
    for (int y = 0; y < cfg.slice_h; ++y)
      for (int x = 0; x < width; ++x) {
        int yy = 0;
        int co = 0;
        int cg = 0;
        rgb_to_ycocg(rgb[size_t(top + y) * in_w + left + x], cfg.depth, yy, co,
                     cg);
        const size_t index = size_t(y) * width + x;
        planes[0][index] = yy;
        planes[1][index] = co;
        planes[2][index] = cg;
      }
    const int s = row * spr + col;
    encode_slice(fmt, cfg, width, planes, s,
                 mem.data() + size_t(s) * fmt.slice_bytes,
                 blocks ? &results[size_t(job)] : nullptr,
                 trace ? &traces[size_t(job)] : nullptr);
  });
  if (blocks)
    for (const auto& part : results)
      blocks->insert(blocks->end(), part.begin(), part.end());
  if (trace) coding_order(cfg, row0, row1, col0, col1, traces, *trace);
}

void sch_decode(const SchConfig& cfg, const std::vector<uint8_t>& mem,
                std::vector<uint32_t>& rgb, std::vector<BlockInfo>* blocks,
                bool* overrun, bool* bp_unsupported) {
  sch_decode_trace(cfg, mem, rgb, blocks, nullptr, overrun, bp_unsupported);
}

void sch_decode_trace(const SchConfig& cfg, const std::vector<uint8_t>& mem,
                      std::vector<uint32_t>& rgb,
                      std::vector<BlockInfo>* blocks,
                      std::vector<SchDecTrace>* trace, bool* overrun,
                      bool* bp_unsupported) {
  if (blocks) blocks->clear();
  if (trace) trace->clear();
  if (overrun) *overrun = false;
  if (bp_unsupported) *bp_unsupported = false;
  rgb.clear();
  SchConfig full = cfg;
  full.partial = false;
  if (!sch_config_legal(full, nullptr)) return;

  const Format fmt = make_format(cfg);
  const int spr = sch_spr(cfg);
  const int count = spr * sch_sr(cfg);
  rgb.assign(size_t(cfg.frame_w) * cfg.frame_h, 0);
  std::vector<std::vector<BlockInfo>> results(static_cast<size_t>(count));
  std::vector<DecodeFlags> flags(static_cast<size_t>(count));
  std::vector<std::vector<SchDecTrace>> traces(trace ? size_t(count) : 0);
  run_slices(cfg, count, [&](int s) {
    const int row = s / spr;
    const int col = s % spr;
    const int width = sch_slice_width(cfg, col);
    std::vector<int> planes[3];
    for (auto& plane : planes) plane.assign(size_t(width) * cfg.slice_h, 0);
    decode_slice(fmt, cfg, width, mem, size_t(s) * fmt.slice_bytes, s, planes,
                 blocks ? &results[size_t(s)] : nullptr,
                 trace ? &traces[size_t(s)] : nullptr, flags[size_t(s)]);
    for (int y = 0; y < cfg.slice_h; ++y)
      for (int x = 0; x < width; ++x) {
        const size_t index = size_t(y) * width + x;
        rgb[size_t(row * cfg.slice_h + y) * cfg.frame_w +
            size_t(col) * cfg.slice_w + x] =
            ycocg_to_rgb(planes[0][index], planes[1][index], planes[2][index],
                         cfg.depth);
      }
  });
  for (int s = 0; s < count; ++s) {
    if (blocks)
      blocks->insert(blocks->end(), results[size_t(s)].begin(),
                     results[size_t(s)].end());
    if (overrun && flags[size_t(s)].overrun) *overrun = true;
    if (bp_unsupported && flags[size_t(s)].bp_unsupported)
      *bp_unsupported = true;
  }
  if (trace) coding_order(cfg, 0, sch_sr(cfg) - 1, 0, spr - 1, traces, *trace);
}
