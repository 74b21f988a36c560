// =============================================================================
// sch_dec_parse_dpi.cpp : model-encoded frames for the parser testbench
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <vector>

#include "../../model/sch_model.h"

namespace {

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------

struct Frame {
  SchConfig cfg;
  std::vector<uint8_t> mem;
  std::vector<uint32_t> decoded;
  std::vector<BlockInfo> blocks;
  std::vector<SchDecTrace> trace;  // coding order
  std::vector<int> first;  // index of block 0 of each slice
  bool overrun = false;
  int image = 0;  // 0 tiles, 1 sine wave, 2 noise at segment starts
  double wave_x = 0.2;
  double wave_y = 0.28;
  int wave_shift = 84;
};

Frame& frame() {
  static Frame instance;
  return instance;
}

// -----------------------------------------------------------------------------
// Source image
// -----------------------------------------------------------------------------

class Random {
 public:
  explicit Random(uint32_t seed) : state_(seed * 2654435761u + 12345u) {}
  uint32_t next() {
    state_ ^= state_ << 13;
    state_ ^= state_ >> 17;
    state_ ^= state_ << 5;
    return state_;
  }
  int below(int limit) { return int(next() % uint32_t(limit)); }

 private:
  uint32_t state_;
};

uint32_t pack(int r, int g, int b, int top) {
  auto clip = [top](int v) { return uint32_t(v < 0 ? 0 : (v > top ? top : v)); };
  return clip(r) | (clip(g) << 10) | (clip(b) << 20);
}

// Tiles of 16 by 16 pixels, each flat, two-colored, a gradient, fine or
// coarse noise, stripes, or line pairs shifted copies of the pair above, so
// that every mode wins somewhere.
std::vector<uint32_t> make_image(int width, int height, int depth, uint32_t seed) {
  Random random(seed);
  const int top = (1 << depth) - 1;
  std::vector<uint32_t> rgb(size_t(width) * height, 0);
  for (int ty = 0; ty < height; ty += 16) {
    for (int tx = 0; tx < width; tx += 16) {
      const int kind = random.below(8);
      const int r0 = random.below(top + 1);
      const int g0 = random.below(top + 1);
      const int b0 = random.below(top + 1);
      const int r1 = random.below(top + 1);
      const int g1 = random.below(top + 1);
      const int b1 = random.below(top + 1);
      const int amplitude = 1 + random.below(kind == 4 ? top : 8 << (depth - 8));
      const int shift = random.below(9) - 4;
      for (int y = ty; y < ty + 16 && y < height; ++y) {
        for (int x = tx; x < tx + 16 && x < width; ++x) {
          uint32_t px = 0;
          const int dx = x - tx;
          const int dy = y - ty;
          switch (kind) {
            case 0:
              px = pack(r0, g0, b0, top);
              break;
            case 1:
              px = random.below(2) ? pack(r0, g0, b0, top) : pack(r1, g1, b1, top);
              break;
            case 2:
              px = pack(r0 + dx * (r1 - r0) / 16, g0 + dy * (g1 - g0) / 16,
                        b0 + (dx + dy) * (b1 - b0) / 32, top);
              break;
            case 3:
            case 4:
              px = pack(r0 + random.below(2 * amplitude + 1) - amplitude,
                        g0 + random.below(2 * amplitude + 1) - amplitude,
                        b0 + random.below(2 * amplitude + 1) - amplitude, top);
              break;
            case 5:
              px = ((x + shift) / 3) % 2 ? pack(r0, g0, b0, top) : pack(r1, g1, b1, top);
              break;
            default: {
              // Line pairs repeat the pair above at a shift, over a noisy
              // first pair, which block prediction codes best
              const int sx = x + shift;
              const int sy = y - 2;
              const bool ready = sy >= 0 && sx >= 0 && sx < width && (sy < ty || sx < tx + 16);
              px = ready ? rgb[size_t(sy) * width + sx]
                         : pack(r0 + random.below(2 * amplitude + 1), g0 + random.below(2 * amplitude + 1),
                                b0 + random.below(2 * amplitude + 1), top);
              break;
            }
          }
          rgb[size_t(y) * width + x] = px;
        }
      }
    }
  }
  return rgb;
}

// A smooth wave whose one-block last slices pull a full head and then six
// slots in the step after, which tests the lookahead refill
std::vector<uint32_t> make_wave(int width, int height, int depth) {
  const Frame& f = frame();
  const int top = (1 << depth) - 1;
  std::vector<uint32_t> rgb(size_t(width) * height, 0);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      const int r = int((std::sin(f.wave_x * (x + f.wave_shift)) *
                             std::cos(f.wave_y * (y + f.wave_shift)) +
                         1.0) *
                        top / 2.0);
      rgb[size_t(y) * width + x] = pack(r, r / 2, top - r, top);
    }
  }
  return rgb;
}

// A flat field with noise in the first block column of every slice and over
// the whole of a narrower last slice. Each block draws its own amplitude, so
// that segment starts cost anything from a few bits to the cost cap.
std::vector<uint32_t> make_edges(int width, int height, int depth, int slice_w, uint32_t seed) {
  Random random(seed);
  const int top = (1 << depth) - 1;
  const int last_x = (width - 1) / slice_w * slice_w;
  const bool narrow = width - last_x < slice_w;
  const int amplitudes[] = {2, 4, 8, 16, 32, 64, 1 << 12};
  std::vector<uint32_t> rgb(size_t(width) * height, 0);
  for (int y0 = 0; y0 < height; y0 += 2) {
    for (int x0 = 0; x0 < width; x0 += 8) {
      const bool noisy = x0 % slice_w == 0 || (narrow && x0 >= last_x);
      const int amplitude = std::min(top, amplitudes[random.below(7)] << (depth - 8));
      const int r0 = random.below(top + 1);
      const int g0 = random.below(top + 1);
      const int b0 = random.below(top + 1);
      for (int y = y0; y < y0 + 2; ++y) {
        for (int x = x0; x < x0 + 8; ++x) {
          const int level = top / 2 + (x0 + y0) % 64;
          rgb[size_t(y) * width + x] =
              noisy ? pack(r0 + random.below(2 * amplitude + 1) - amplitude,
                           g0 + random.below(2 * amplitude + 1) - amplitude,
                           b0 + random.below(2 * amplitude + 1) - amplitude, top)
                    : pack(level, level, level, top);
        }
      }
    }
  }
  return rgb;
}

const BlockInfo* find(int slice, int n) {
  const Frame& f = frame();
  if (slice < 0 || size_t(slice) >= f.first.size()) return nullptr;
  const size_t index = size_t(f.first[size_t(slice)]) + size_t(n);
  if (f.first[size_t(slice)] < 0 || index >= f.blocks.size()) return nullptr;
  const BlockInfo& info = f.blocks[index];
  if (info.slice != slice || info.n != n) return nullptr;
  return &info;
}

}  // namespace

// -----------------------------------------------------------------------------
// Imports of the testbench
// -----------------------------------------------------------------------------

extern "C" void sch_dp_table(int index, int threshold, int qp) {
  if (index < 0 || index >= 16) return;
  frame().cfg.th[index] = int16_t(threshold);
  frame().cfg.qp[index] = uint8_t(qp);
}

// Returns 1 when the model takes the configuration
extern "C" int sch_dp_config(int frame_w, int frame_h, int slice_w, int slice_h, int depth,
                             int bpp, int qp_init, int has_bp) {
  Frame& f = frame();
  f.cfg.frame_w = frame_w;
  f.cfg.frame_h = frame_h;
  f.cfg.slice_w = slice_w;
  f.cfg.slice_h = slice_h;
  f.cfg.depth = depth;
  f.cfg.bpp = bpp;
  f.cfg.qp_init = qp_init;
  f.cfg.fm_base = 0;
  f.cfg.mode_mask = SCH_MASK_ALL;
  f.cfg.has_bp = has_bp != 0;
  f.cfg.has_10bit = true;
  f.cfg.threads = 1;
  return sch_config_legal(f.cfg, nullptr) ? 1 : 0;
}

// Selects the image that sch_dp_encode codes: 0 tiles, 1 sine wave, 2 noise
// at segment starts
extern "C" void sch_dp_image(int kind) { frame().image = kind; }

// Sets the sine wave's frequencies, in thousandths per pixel, and its shift
extern "C" void sch_dp_wave(int x_thousandths, int y_thousandths, int shift) {
  Frame& f = frame();
  f.wave_x = x_thousandths / 1000.0;
  f.wave_y = y_thousandths / 1000.0;
  f.wave_shift = shift;
}

// Encodes a synthetic image with every mode allowed. Returns the number of
// memory bytes.
extern "C" int sch_dp_encode(int seed) {
  Frame& f = frame();
  std::vector<uint32_t> rgb;
  if (f.image == 1) {
    rgb = make_wave(f.cfg.frame_w, f.cfg.frame_h, f.cfg.depth);
  } else if (f.image == 2) {
    rgb = make_edges(f.cfg.frame_w, f.cfg.frame_h, f.cfg.depth, f.cfg.slice_w, uint32_t(seed));
  } else {
    rgb = make_image(f.cfg.frame_w, f.cfg.frame_h, f.cfg.depth, uint32_t(seed));
  }
  f.mem.clear();
  sch_encode(f.cfg, rgb, f.mem, nullptr);
  return int(f.mem.size());
}

// The test runner names a known issue's expectations in SCH_TB_KNOWN_ISSUE,
// one a line. Returns 1 when the failure text is one of them, alone or
// followed by its measured value in parentheses.
extern "C" int sch_dp_known_issue(const char* text) {
  const char* label = std::getenv("SCH_TB_KNOWN_ISSUE");
  if (label == nullptr || text == nullptr) return 0;
  while (*label != '\0') {
    const char* end = std::strchr(label, '\n');
    const size_t length = end ? size_t(end - label) : std::strlen(label);
    if (length > 0 && std::strncmp(text, label, length) == 0 &&
        (text[length] == '\0' || std::strncmp(text + length, " (", 2) == 0))
      return 1;
    label += end ? length + 1 : length;
  }
  return 0;
}

extern "C" void sch_dp_resize(int bytes) { frame().mem.assign(size_t(bytes), 0); }

extern "C" void sch_dp_set_byte(int address, int value) {
  Frame& f = frame();
  if (address >= 0 && size_t(address) < f.mem.size()) f.mem[size_t(address)] = uint8_t(value);
}

// Decodes the memory image with traces. Returns the number of blocks.
extern "C" int sch_dp_decode() {
  Frame& f = frame();
  f.decoded.clear();
  f.blocks.clear();
  f.trace.clear();
  f.overrun = false;
  sch_decode_trace(f.cfg, f.mem, f.decoded, &f.blocks, &f.trace, &f.overrun);

  const int slices = sch_spr(f.cfg) * sch_sr(f.cfg);
  f.first.assign(size_t(slices), -1);
  for (size_t i = 0; i < f.blocks.size(); ++i) {
    const BlockInfo& info = f.blocks[i];
    if (info.n == 0 && info.slice >= 0 && info.slice < slices) f.first[size_t(info.slice)] = int(i);
  }
  return int(f.trace.size());
}

extern "C" int sch_dp_overrun() { return frame().overrun ? 1 : 0; }

extern "C" int sch_dp_byte(int address) {
  const Frame& f = frame();
  if (address < 0 || size_t(address) >= f.mem.size()) return 0;
  return f.mem[size_t(address)];
}

// Returns 0 when the model has no such block
extern "C" int sch_dp_block(int slice, int n, int* mode, int* two, int* param, int* qp, int* bits,
                            int* header_bits) {
  const BlockInfo* info = find(slice, n);
  if (info == nullptr) return 0;
  *mode = info->mode;
  *two = info->two_color;
  *param = info->param;
  *qp = info->qp_rc;
  *bits = info->bits;
  *header_bits = info->header_bits;
  return 1;
}

extern "C" int sch_dp_group_bits(int slice, int n, int comp, int group) {
  const BlockInfo* info = find(slice, n);
  if (info == nullptr || comp < 0 || comp > 2 || group < 0 || group > 3) return -1;
  return info->group_bits[comp][group];
}

// Block i of the decoder trace in coding order; returns 0 past the end
extern "C" int sch_dp_trace(int i, int* slice, int* n, int* mode, int* two, int* map, int* param,
                            int* qp, int* header_bits, int* bits) {
  const Frame& f = frame();
  if (i < 0 || size_t(i) >= f.trace.size()) return 0;
  const SchDecTrace& t = f.trace[size_t(i)];
  *slice = t.slice;
  *n = t.n;
  *mode = t.mode;
  *two = t.two_color;
  *map = int(t.map);
  *param = t.param;
  *qp = t.qp_rc;
  *header_bits = t.header_bits;
  *bits = t.bits;
  return 1;
}

extern "C" int sch_dp_trace_level(int i, int comp, int index) {
  const Frame& f = frame();
  if (i < 0 || size_t(i) >= f.trace.size() || comp < 0 || comp > 2 || index < 0 || index > 15)
    return -1;
  return f.trace[size_t(i)].levels[comp][index];
}

extern "C" int sch_dp_trace_k(int i, int comp, int group) {
  const Frame& f = frame();
  if (i < 0 || size_t(i) >= f.trace.size() || comp < 0 || comp > 2 || group < 0 || group > 3)
    return -1;
  return f.trace[size_t(i)].k_in[comp][group];
}

extern "C" int sch_dp_trace_group_bits(int i, int comp, int group) {
  const Frame& f = frame();
  if (i < 0 || size_t(i) >= f.trace.size() || comp < 0 || comp > 2 || group < 0 || group > 3)
    return -1;
  return f.trace[size_t(i)].group_bits[comp][group];
}

// Reconstruction of one pixel of trace block i, packed by sch_pack_ycocg.
// Every packed value is a legal word, so the caller checks i with
// sch_dp_trace first.
extern "C" int sch_dp_trace_recon(int i, int pixel) {
  const Frame& f = frame();
  if (i < 0 || size_t(i) >= f.trace.size() || pixel < 0 || pixel > 15) return 0;
  return int(f.trace[size_t(i)].recon[pixel]);
}

// Decoded RGB pixel of the frame; returns -1 when out of range
extern "C" int sch_dp_pixel(int x, int y) {
  const Frame& f = frame();
  if (x < 0 || y < 0 || x >= f.cfg.frame_w || y >= f.cfg.frame_h) return -1;
  const size_t index = size_t(y) * size_t(f.cfg.frame_w) + size_t(x);
  if (index >= f.decoded.size()) return -1;
  return int(f.decoded[index]);
}
