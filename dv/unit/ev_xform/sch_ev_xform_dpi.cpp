// =============================================================================
// sch_ev_xform_dpi.cpp : model-encoded blocks for the transform evaluator
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../../model/sch_model.h"

namespace {

std::vector<SchEncTrace> traced;

uint32_t pack_rgb(int r, int g, int b) {
  return uint32_t(r) | uint32_t(g) << 10 | uint32_t(b) << 20;
}

int clip(int value, int top) {
  return value < 0 ? 0 : (value > top ? top : value);
}

// Test frames: a noisy gradient, full-scale noise, pixels at 0 and full
// scale, striped edges, and flat bars at both ends with a ramp between.
std::vector<uint32_t> make_frame(int width, int height, int depth, int pattern,
                                 uint32_t seed) {
  std::mt19937 rng(seed);
  const int top = (1 << depth) - 1;
  auto spread = [&](int range) { return int(rng() % (2 * range + 1)) - range; };
  const int bar_r = int(rng() % (top + 1));
  const int bar_g = int(rng() % (top + 1));
  const int bar_b = int(rng() % (top + 1));
  std::vector<uint32_t> rgb(size_t(width) * height);
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      int r = 0;
      int g = 0;
      int b = 0;
      switch (pattern % 5) {
        case 0:
          r = clip(x * top / (width - 1) + spread(6), top);
          g = clip(y * top / (height - 1) + spread(6), top);
          b = clip((x + y) * top / (width + height - 2) + spread(6), top);
          break;
        case 1:
          r = int(rng() % (top + 1));
          g = int(rng() % (top + 1));
          b = int(rng() % (top + 1));
          break;
        case 2:
          r = (rng() & 1) ? top : 0;
          g = (rng() & 1) ? top : 0;
          b = (rng() & 1) ? top : 0;
          break;
        case 3:
          r = ((x / 3) & 1) ? clip(bar_r + spread(2), top) : top - bar_r;
          g = ((x / 3) & 1) ? clip(bar_g + spread(2), top) : top - bar_g;
          b = ((y / 2) & 1) ? bar_b : top - bar_b;
          break;
        default:
          if (x < width / 3) {
            r = g = b = 0;
          } else if (x >= 2 * width / 3) {
            r = g = b = top;
          } else {
            r = clip((x - width / 3) * top * 3 / width, top);
            g = top - r;
            b = (y & 2) ? top : 0;
          }
          break;
      }
      rgb[size_t(y) * width + x] = pack_rgb(r, g, b);
    }
  return rgb;
}

}  // namespace

// Encodes one frame and keeps its block trace. A qp of 0 or more fixes every
// block's QP through QP_INIT and the QP table. Returns the number of blocks,
// or -1 for a configuration the model refuses.
extern "C" int xf_model_encode(int depth, int bpp, int frame_w, int frame_h, int slice_w,
                               int slice_h, int qp, int pattern, int seed) {
  SchConfig cfg;
  cfg.frame_w = frame_w;
  cfg.frame_h = frame_h;
  cfg.slice_w = slice_w;
  cfg.slice_h = slice_h;
  cfg.depth = depth;
  cfg.bpp = bpp;
  cfg.threads = 1;
  if (qp >= 0) {
    cfg.qp_init = qp;
    for (uint8_t& entry : cfg.qp) entry = uint8_t(qp);
  }
  std::string why;
  if (!sch_config_legal(cfg, &why)) {
    std::fprintf(stderr, "model refuses the configuration: %s\n", why.c_str());
    return -1;
  }
  const std::vector<uint32_t> rgb = make_frame(frame_w, frame_h, depth, pattern, uint32_t(seed));
  std::vector<uint8_t> mem;
  traced.clear();
  sch_encode_trace(cfg, rgb, mem, nullptr, &traced);
  return int(traced.size());
}

// Context and transform candidate of one traced block. Arrays are flat:
// source, levels and recon [component][16], above [line][component][column],
// k and group bits [component][group].
extern "C" void xf_model_block(int index, int* has_above, int* qp, int* source, int* above,
                               int* inside, int* k, int* offered, int* levels, int* group_bits,
                               int* bits, long long* dist, int* recon) {
  const SchEncTrace& block = traced.at(size_t(index));
  const SchTraceMode& xform = block.mode[SCH_MODE_TRANSFORM];
  *has_above = block.has_above;
  *qp = block.qp_rc;
  *offered = xform.offered;
  *bits = xform.bits;
  *dist = xform.dist;
  for (int c = 0; c < 3; ++c) {
    for (int i = 0; i < 16; ++i) {
      source[16 * c + i] = block.source[c][i];
      levels[16 * c + i] = xform.levels[c][i];
    }
    for (int g = 0; g < 4; ++g) {
      k[4 * c + g] = block.k_in[c][g];
      group_bits[4 * c + g] = xform.group_bits[c][g];
    }
  }
  for (int line = 0; line < 2; ++line)
    for (int c = 0; c < 3; ++c)
      for (int col = 0; col < SCH_ABOVE_COLS; ++col)
        above[(3 * line + c) * SCH_ABOVE_COLS + col] = block.above[line][c][col];
  for (int col = 0; col < SCH_ABOVE_COLS; ++col) inside[col] = block.above_inside[col];
  for (int i = 0; i < 16; ++i) {
    int y = 0;
    int co = 0;
    int cg = 0;
    sch_unpack_ycocg(xform.recon[i], y, co, cg);
    recon[i] = y;
    recon[16 + i] = co;
    recon[32 + i] = cg;
  }
}
