// =============================================================================
// sch_enc_nbr_dpi.cpp : model-encoded blocks for the neighbourhood store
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

int clip(int value, int top) { return value < 0 ? 0 : (value > top ? top : value); }

// Smooth ramps with noise, full-scale noise, vertical and diagonal edges, and
// flat areas with two colours, so that every DPCM predictor wins somewhere
std::vector<uint32_t> make_frame(int width, int height, int depth, int pattern,
                                 uint32_t seed) {
  std::mt19937 rng(seed);
  const int top = (1 << depth) - 1;
  auto spread = [&](int range) { return int(rng() % (2 * range + 1)) - range; };
  const int base = int(rng() % (top + 1));
  std::vector<uint32_t> rgb(size_t(width) * height);
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      int r = 0;
      int g = 0;
      int b = 0;
      switch (pattern % 5) {
        case 0:
          r = clip(base + x * 3 - y * 2 + spread(3), top);
          g = clip(x * top / (width - 1) + spread(2), top);
          b = clip(y * top / (height - 1) + spread(4), top);
          break;
        case 1:
          r = int(rng() % (top + 1));
          g = int(rng() % (top + 1));
          b = int(rng() % (top + 1));
          break;
        case 2:
          r = ((x + y) / 5) & 1 ? top : 0;
          g = ((x - y + 64) / 7) & 1 ? clip(base + spread(2), top) : top / 3;
          b = (x / 4) & 1 ? top - base : base;
          break;
        case 3:
          r = g = b = (x / 8 + y / 2) & 1 ? base : top - base;
          break;
        default:
          r = clip(base + ((x * x + y * 7) % 61) - 30, top);
          g = clip(top / 2 + ((x / 2) & 3) * 9 - y % 5, top);
          b = clip(((x ^ y) & 15) * top / 15, top);
          break;
      }
      rgb[size_t(y) * width + x] = pack_rgb(r, g, b);
    }
  return rgb;
}

}  // namespace

extern "C" int nbr_model_min_slice_h(int slice_w, int depth, int bpp) {
  return sch_min_slice_h(slice_w, depth, bpp);
}

// Encodes one frame, or the window of a partial update, and keeps its block
// trace. Returns the number of blocks, or -1 for a configuration the model
// refuses.
extern "C" int nbr_model_encode(int depth, int bpp, int frame_w, int frame_h, int slice_w,
                                int slice_h, int qp_init, int partial, int col0, int col1,
                                int row0, int row1, int pattern, int seed) {
  SchConfig cfg;
  cfg.frame_w = frame_w;
  cfg.frame_h = frame_h;
  cfg.slice_w = slice_w;
  cfg.slice_h = slice_h;
  cfg.depth = depth;
  cfg.bpp = bpp;
  cfg.qp_init = qp_init;
  cfg.partial = partial != 0;
  cfg.win_col0 = col0;
  cfg.win_col1 = col1;
  cfg.win_row0 = row0;
  cfg.win_row1 = row1;
  cfg.threads = 1;
  std::string why;
  if (!sch_config_legal(cfg, &why)) {
    std::fprintf(stderr, "model refuses the configuration: %s\n", why.c_str());
    return -1;
  }
  int width = frame_w;
  int height = frame_h;
  if (cfg.partial) {
    width = 0;
    for (int col = col0; col <= col1; ++col) width += sch_slice_width(cfg, col);
    height = (row1 - row0 + 1) * slice_h;
  }
  const std::vector<uint32_t> rgb = make_frame(width, height, depth, pattern, uint32_t(seed));
  std::vector<uint8_t> mem;
  traced.clear();
  sch_encode_trace(cfg, rgb, mem, nullptr, &traced);
  return int(traced.size());
}

// One traced block. Pixels are packed as the hardware's YCoCg words, the line
// pair above is flat [line][column], k is flat [component][group].
extern "C" void nbr_model_block(int index, int* slice, int* slice_col, int* n, int* nb,
                                int* block_row, int* x0, int* width, int* qp, int* has_above,
                                int* pred, int* k_in, int* k_out, int* qp_after8,
                                int* source, int* recon, int* above, int* inside) {
  const SchEncTrace& block = traced.at(size_t(index));
  *slice = block.slice;
  *slice_col = block.slice_col;
  *n = block.n;
  *nb = block.nb;
  *block_row = block.block_row;
  *x0 = block.x0;
  *width = block.width;
  *qp = block.qp_rc;
  *has_above = block.has_above;
  *pred = block.dpcm_predictor;
  *qp_after8 = block.qp_after8;
  for (int c = 0; c < 3; ++c)
    for (int g = 0; g < 4; ++g) {
      k_in[4 * c + g] = block.k_in[c][g];
      k_out[4 * c + g] = block.k_out[c][g];
    }
  for (int i = 0; i < 16; ++i) {
    source[i] = int(sch_pack_ycocg(block.source[0][i], block.source[1][i], block.source[2][i]));
    recon[i] = int(block.mode[block.chosen].recon[i]);
  }
  for (int line = 0; line < 2; ++line)
    for (int col = 0; col < SCH_ABOVE_COLS; ++col)
      above[SCH_ABOVE_COLS * line + col] =
          int(sch_pack_ycocg(block.above[line][0][col], block.above[line][1][col],
                             block.above[line][2][col]));
  for (int col = 0; col < SCH_ABOVE_COLS; ++col) inside[col] = block.above_inside[col];
}
