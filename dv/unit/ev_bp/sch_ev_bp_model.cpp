// =============================================================================
// sch_ev_bp_model.cpp : model-encoded frames for the evaluator testbench
// =============================================================================

#include <cstdint>
#include <random>
#include <vector>

#include "../../model/sch_model.h"

namespace {

// =============================================================================
// Frame content
// =============================================================================

struct Frames {
  SchConfig                cfg;
  std::vector<SchEncTrace> trace;
};

Frames& frames() {
  static Frames state;
  return state;
}

uint32_t pack_rgb(int r, int g, int b) {
  return uint32_t(r) | (uint32_t(g) << 10) | (uint32_t(b) << 20);
}

int clamp_to(int v, int top) { return v < 0 ? 0 : (v > top ? top : v); }

// Kinds: 0 gradients with noise, 1 vertical stripes of a random period,
// 2 rows that repeat the row above shifted sideways, 3 noise, 4 flat patches
// with edges.
std::vector<uint32_t> make_frame(int width, int height, int depth, int kind,
                                 std::mt19937& generator) {
  const int top = (1 << depth) - 1;
  std::uniform_int_distribution<int> sample(0, top);
  std::uniform_int_distribution<int> noise(-3, 3);
  std::vector<uint32_t> rgb(size_t(width) * height);
  const int period = 2 + int(generator() % 30);
  const int shift = int(generator() % 33) - 16;
  std::vector<int> stripe(size_t(period) * 3);
  for (int& v : stripe) v = sample(generator);
  const int base[3] = {sample(generator), sample(generator), sample(generator)};
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      int c[3];
      for (int k = 0; k < 3; ++k) {
        switch (kind) {
          case 0:
            c[k] = clamp_to(base[k] + (x * (k + 1)) / 3 - y / 2 + noise(generator), top);
            break;
          case 1:
            c[k] = clamp_to(stripe[size_t(((x % period) * 3) + k)] + noise(generator), top);
            break;
          case 2: {
            const int column = ((x + y / 2 * shift) % period + period) % period;
            c[k] = clamp_to(stripe[size_t(column * 3 + k)] + noise(generator) / 2, top);
            break;
          }
          case 3: c[k] = sample(generator); break;
          default:
            c[k] = ((x / 12 + y / 5) % 3 == 0) ? base[k] : stripe[size_t(k)];
            break;
        }
      }
      rgb[size_t(y) * width + x] = pack_rgb(c[0], c[1], c[2]);
    }
  return rgb;
}

}  // namespace

// =============================================================================
// DPI-C entry points
// =============================================================================

// Encodes one frame and keeps its trace. Returns the number of blocks, or -1
// for a configuration the model refuses.
extern "C" int ev_bp_model_frame(int frame_w, int frame_h, int slice_w, int slice_h, int depth,
                                 int bpp, int qp_init, int kind, int seed) {
  Frames& state = frames();
  state.cfg = SchConfig();
  state.cfg.frame_w = frame_w;
  state.cfg.frame_h = frame_h;
  state.cfg.slice_w = slice_w;
  state.cfg.slice_h = slice_h;
  state.cfg.depth = depth;
  state.cfg.bpp = bpp;
  state.cfg.qp_init = qp_init;
  state.cfg.threads = 1;
  state.trace.clear();
  if (!sch_config_legal(state.cfg, nullptr)) return -1;

  std::mt19937 generator(static_cast<uint32_t>(seed));
  const std::vector<uint32_t> rgb = make_frame(frame_w, frame_h, depth, kind, generator);
  std::vector<uint8_t> mem;
  sch_encode_trace(state.cfg, rgb, mem, nullptr, &state.trace);
  return int(state.trace.size());
}

// Smallest legal SLICE_H for a width and rate
extern "C" int ev_bp_model_min_slice_h(int slice_w, int depth, int bpp) {
  return sch_min_slice_h(slice_w, depth, bpp);
}

// Fields of block b of the kept trace. The indices a, b and c select within
// array fields and are ignored elsewhere.
enum Field {
  kSlice = 0,
  kSliceRow,
  kSliceCol,
  kN,
  kNb,
  kBlockRow,
  kX0,
  kWidth,
  kQp,
  kKIn,
  kHasAbove,
  kAbove,
  kAboveInside,
  kSource,
  kBpOffered,
  kBpOffset,
  kBpLevel,
  kBpRecon,
  kBpHeader,
  kBpGroup,
  kBpBits,
  kBpDistLow,
  kBpDistHigh
};

extern "C" int ev_bp_model_field(int block, int field, int a, int b, int c) {
  const SchEncTrace& t = frames().trace.at(size_t(block));
  const SchTraceMode& bp = t.mode[SCH_MODE_BP];
  switch (field) {
    case kSlice: return t.slice;
    case kSliceRow: return t.slice_row;
    case kSliceCol: return t.slice_col;
    case kN: return t.n;
    case kNb: return t.nb;
    case kBlockRow: return t.block_row;
    case kX0: return t.x0;
    case kWidth: return t.width;
    case kQp: return t.qp_rc;
    case kKIn: return t.k_in[a][b];
    case kHasAbove: return t.has_above;
    case kAbove: return t.above[a][b][c];
    case kAboveInside: return t.above_inside[a];
    case kSource: return t.source[a][b];
    case kBpOffered: return bp.offered;
    case kBpOffset: return bp.param;
    case kBpLevel: return bp.levels[a][b];
    case kBpRecon: return int(bp.recon[a]);
    case kBpHeader: return bp.header_bits;
    case kBpGroup: return bp.group_bits[a][b];
    case kBpBits: return bp.bits;
    case kBpDistLow: return int(uint32_t(uint64_t(bp.dist)));
    case kBpDistHigh: return int(uint32_t(uint64_t(bp.dist) >> 32));
    default: return 0;
  }
}
