// =============================================================================
// sch_tb_score.cpp : scoreboards, configuration and test entry points
// =============================================================================

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <utility>

#include "sch_tb.h"
#include "svdpi.h"

namespace tb {

// Declared by the other harness files
int queue_frame(const Image& sent, int fault, int arg0, int arg1, uint64_t seed, Image& repaired);
std::vector<uint8_t> memory_as_read(uint32_t base, size_t size);
void allow_writes(uint32_t start, uint32_t size);
void allow_reads(uint32_t start, uint32_t size);
void clear_allowed_reads();

// =============================================================================
// Reporting
// =============================================================================

const char* const kCheckNames[kCheckCount] = {
    "memory slices", "output pixels", "output frames", "encoder blocks", "decoder blocks",
    "error bounds", "decoder error bounds", "AXI transfers", "output beats", "register values"};

namespace {

constexpr int kPrintLimit = 40;

uint64_t errors = 0;
uint64_t checks[kCheckCount] = {};

struct KnownIssue {
  std::string expectation;
  uint64_t excused = 0;
};

// The test runner sets SCH_TB_KNOWN_ISSUE only for a test listed as a known
// issue, with its expectations one a line. A failure is excused when its text
// is one of them, alone or followed by the measured value in parentheses, and
// any other still fails.
std::vector<KnownIssue>& known_issues() {
  static std::vector<KnownIssue> issues = [] {
    std::vector<KnownIssue> list;
    const char* value = std::getenv("SCH_TB_KNOWN_ISSUE");
    std::string text = value ? value : "";
    size_t start = 0;
    while (start <= text.size()) {
      size_t end = std::min(text.find('\n', start), text.size());
      if (end > start) list.push_back({text.substr(start, end - start)});
      start = end + 1;
    }
    return list;
  }();
  return issues;
}

KnownIssue* known_issue(const char* text) {
  for (KnownIssue& issue : known_issues()) {
    const std::string& label = issue.expectation;
    if (std::strncmp(text, label.c_str(), label.size()) != 0) continue;
    const char* rest = text + label.size();
    if (*rest == '\0' || std::strncmp(rest, " (", 2) == 0) return &issue;
  }
  return nullptr;
}

}  // namespace

void fail(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  unsigned long long now = cycle();

  if (KnownIssue* issue = known_issue(text)) {
    ++issue->excused;
    if (issue->excused <= kPrintLimit) std::printf("KNOWN cycle %llu: %s\n", now, text);
    std::fflush(stdout);
    return;
  }

  ++errors;
  if (errors > kPrintLimit) return;
  std::printf("FAIL cycle %llu: %s\n", now, text);
  if (errors == kPrintLimit) std::printf("FAIL further failures are counted, not printed\n");
  std::fflush(stdout);
}

void note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("note: %s\n", text);
  std::fflush(stdout);
}

void count(Check check, uint64_t amount) { checks[check] += amount; }

Random& rng() {
  static Random instance;
  return instance;
}

uint64_t hash(uint64_t value) {
  value ^= value >> 33;
  value *= 0xFF51AFD7ED558CCDull;
  value ^= value >> 33;
  value *= 0xC4CEB9FE1A85EC53ull;
  return value ^ (value >> 33);
}

// =============================================================================
// Configuration
// =============================================================================

Build& build() {
  static Build instance;
  return instance;
}

SchConfig& working_config() {
  static SchConfig instance;
  return instance;
}

unsigned& mode_mask() {
  static unsigned instance = SCH_MASK_ALL;
  return instance;
}

int window_width(const SchConfig& cfg) {
  const int spr = sch_spr(cfg);
  const int first = cfg.partial ? cfg.win_col0 : 0;
  const int last = cfg.partial ? cfg.win_col1 : spr - 1;
  int width = 0;
  for (int col = first; col <= last && col < spr; ++col) width += sch_slice_width(cfg, col);
  return width;
}

int window_height(const SchConfig& cfg) {
  if (!cfg.partial) return cfg.frame_h;
  return (cfg.win_row1 - cfg.win_row0 + 1) * cfg.slice_h;
}

bool same_format(const SchConfig& a, const SchConfig& b) {
  if (a.frame_w != b.frame_w || a.frame_h != b.frame_h || a.slice_w != b.slice_w ||
      a.slice_h != b.slice_h || a.depth != b.depth || a.bpp != b.bpp || a.qp_init != b.qp_init ||
      a.fm_base != b.fm_base)
    return false;
  for (int index = 0; index < 16; ++index)
    if (a.th[index] != b.th[index] || a.qp[index] != b.qp[index]) return false;
  return true;
}

std::string describe(const SchConfig& cfg) {
  char text[256];
  std::snprintf(text, sizeof text, "%dx%d, slices %dx%d, %d-bit %d bpp, QP_INIT %d, base 0x%08x%s",
                cfg.frame_w, cfg.frame_h, cfg.slice_w, cfg.slice_h, cfg.depth, cfg.bpp,
                cfg.qp_init, cfg.fm_base, cfg.partial ? ", partial" : "");
  std::string out = text;
  if (cfg.partial) {
    std::snprintf(text, sizeof text, " columns %d..%d rows %d..%d", cfg.win_col0, cfg.win_col1,
                  cfg.win_row0, cfg.win_row1);
    out += text;
  }
  return out;
}

int64_t block_key(int slice, int n) { return int64_t(slice) << 32 | uint32_t(n); }

// =============================================================================
// Error bound of the slice format
// =============================================================================

namespace {

const int kMidBits[3][3] = {{2, 1, 1}, {3, 1, 2}, {4, 1, 2}};

int rate_index(const SchConfig& cfg) {
  if (cfg.depth == 10) return 2;
  return cfg.bpp == 6 ? 0 : 1;
}

int error_bound(const SchConfig& cfg, int mode, int comp, int qp) {
  const int shift = sch_shift(comp, qp);
  switch (mode) {
    case SCH_MODE_FLAT: return 0;
    case SCH_MODE_DPCM:
    case SCH_MODE_BP: return shift >= 1 ? 1 << (shift - 1) : 0;
    case SCH_MODE_TRANSFORM: return 1 << (shift + 1);
    default: {
      const int width = comp == 0 ? cfg.depth : cfg.depth + 1;
      return 1 << (width - kMidBits[rate_index(cfg)][comp] - 1);
    }
  }
}

const char* mode_name(int mode) {
  static const char* const names[] = {"transform", "DPCM", "block prediction", "midpoint",
                                      "flat/two-color"};
  return mode >= 0 && mode < 5 ? names[mode] : "unknown";
}

// Source pixel i of block n of slice s, within the window of cfg
uint32_t block_pixel(const EncodeExpect& frame, int slice, int n, int i) {
  const SchConfig& cfg = frame.cfg;
  const int spr = sch_spr(cfg);
  const int row = slice / spr;
  const int col = slice % spr;
  const int width = sch_slice_width(cfg, col);
  const int columns = width / 8;
  const int x0 = (col - (cfg.partial ? cfg.win_col0 : 0)) * cfg.slice_w;
  const int y0 = (row - (cfg.partial ? cfg.win_row0 : 0)) * cfg.slice_h;
  const int x = x0 + (n % columns) * 8 + (i & 7);
  const int y = y0 + (n / columns) * 2 + (i >> 3);
  return frame.source.at(x, y);
}

void unpack(uint32_t word, int value[3]) { sch_unpack_ycocg(word, value[0], value[1], value[2]); }

// =============================================================================
// Encoder scoreboard
// =============================================================================

std::deque<std::shared_ptr<EncodeExpect>> encode_queue;
std::map<int, std::shared_ptr<EncodeExpect>> encode_frames;
bool require_midpoint = false;

struct BoundMiss {
  int pixel = 0;
  int comp = 0;
  int recon = 0;
  int source = 0;
  int bound = 0;
};

bool within_bound(const EncodeExpect& frame, int slice, int n, int mode, int qp,
                  const svBitVecVal* pix, BoundMiss& miss) {
  const SchConfig& cfg = frame.cfg;
  for (int i = 0; i < 16; ++i) {
    int source[3];
    int recon[3];
    rgb_to_ycocg(block_pixel(frame, slice, n, i), cfg.depth, source[0], source[1], source[2]);
    unpack(pix[i], recon);
    for (int comp = 0; comp < 3; ++comp) {
      const int bound = error_bound(cfg, mode, comp, qp);
      if (std::abs(recon[comp] - source[comp]) > bound) {
        miss = {i, comp, recon[comp], source[comp], bound};
        return false;
      }
    }
  }
  return true;
}

void check_bound(const EncodeExpect& frame, int slice, int n, int mode, int qp,
                 const svBitVecVal* pix) {
  BoundMiss miss;
  count(kCheckBound, 48);
  if (!within_bound(frame, slice, n, mode, qp, pix, miss))
    fail("encoder slice %d block %d pixel %d component %d: %s at QP %d reconstructs %d "
         "from %d, error %d above the bound %d",
         slice, n, miss.pixel, miss.comp, mode_name(mode), qp, miss.recon, miss.source,
         std::abs(miss.recon - miss.source), miss.bound);
}

bool block_qualifies(const EncodeExpect& frame, int slice, int n) {
  const uint32_t mask = sample_mask(frame.cfg.depth);
  const uint32_t first = block_pixel(frame, slice, n, 0) & mask;
  uint32_t second = first;
  for (int i = 1; i < 16; ++i) {
    const uint32_t pixel = block_pixel(frame, slice, n, i) & mask;
    if (pixel == first) continue;
    if (second == first) second = pixel;
    if (pixel != second) return false;
  }
  return true;
}

void encoder_block(int slice, int n, int mode, int qp, const svBitVecVal* pix) {
  if (encode_queue.empty()) {
    fail("encoder reconstructed slice %d block %d while no frame was expected", slice, n);
    return;
  }
  EncodeExpect& frame = *encode_queue.front();
  const int64_t key = block_key(slice, n);
  auto found = frame.blocks.find(key);
  if (found == frame.blocks.end()) {
    fail("encoder reconstructed slice %d block %d, which frame %d does not hold", slice, n,
         frame.id);
    return;
  }
  if (frame.seen[key]) {
    fail("encoder reconstructed slice %d block %d of frame %d twice", slice, n, frame.id);
    return;
  }
  frame.seen[key] = true;
  ++frame.seen_count;
  count(kCheckEncRec);

  const BlockInfo& want = found->second;
  if (mode != want.mode) {
    fail("encoder slice %d block %d: mode %s, model %s", slice, n, mode_name(mode),
         mode_name(want.mode));
  } else if (mode != SCH_MODE_FLAT && qp != want.block_qp) {
    fail("encoder slice %d block %d: block QP %d, model %d", slice, n, qp, want.block_qp);
  } else {
    for (int i = 0; i < 16; ++i)
      if (pix[i] != want.recon[i]) {
        int got[3];
        int model[3];
        unpack(pix[i], got);
        unpack(want.recon[i], model);
        fail("encoder slice %d block %d (%s) pixel %d: YCoCg %d %d %d, model %d %d %d", slice,
             n, mode_name(mode), i, got[0], got[1], got[2], model[0], model[1], model[2]);
        break;
      }
  }
  if (mode < 0 || mode > SCH_MODE_FLAT) fail("encoder slice %d block %d: mode code %d", slice, n, mode);
  else if (mode == SCH_MODE_BP && !build().has_bp)
    fail("encoder slice %d block %d: block prediction in a build without it", slice, n);
  if (qp > sch_qp_max(frame.cfg)) fail("encoder slice %d block %d: block QP %d above QP_MAX", slice, n, qp);
  check_bound(frame, slice, n, mode, qp, pix);

  // A flat or two-color block is exact in every mode the decision may pick
  if (block_qualifies(frame, slice, n)) {
    BoundMiss miss;
    if (!within_bound(frame, slice, n, SCH_MODE_FLAT, 0, pix, miss))
      fail("encoder slice %d block %d pixel %d component %d: flat or two-color block coded as %s "
           "reconstructs %d from %d",
           slice, n, miss.pixel, miss.comp, mode_name(mode), miss.recon, miss.source);
  }
  if (require_midpoint) {
    const int want_mode = block_qualifies(frame, slice, n) ? SCH_MODE_FLAT : SCH_MODE_MIDPOINT;
    if (mode != want_mode)
      fail("encoder slice %d block %d: full-scale noise coded as %s, expected %s", slice, n,
           mode_name(mode), mode_name(want_mode));
  }
  if (frame.seen_count == frame.blocks.size()) encode_queue.pop_front();
}

// =============================================================================
// Decoder scoreboard
// =============================================================================

constexpr size_t kMaxCandidates = 8;

std::vector<std::shared_ptr<DecodeExpect>> candidates;
int next_candidate = 1;
constexpr int kGroups = 64;  // bits of a group mask

struct DecodeFrame {
  bool open = false;
  uint64_t groups = 0;
  std::map<int, uint64_t> slices;
  std::map<int64_t, bool> seen;
  size_t blocks = 0;
  bool failed = false;
  int differ[5] = {0, 0, 0, 0, 0};  // blocks unlike the newest frame, by its mode
};

void report_decode_frame(const DecodeFrame& frame) {
  if (!frame.failed) return;
  note("decoded frame: blocks unlike the newest expected frame, by the model's mode: transform "
       "%d, DPCM %d, block prediction %d, midpoint %d, flat/two-color %d",
       frame.differ[0], frame.differ[1], frame.differ[2], frame.differ[3], frame.differ[4]);
}

DecodeFrame decode_frame;
uint64_t decoded_rec_frames = 0;
bool last_frame_newest = false;
uint64_t last_frame_first = 0;
uint64_t last_frame_last = 0;

size_t frame_blocks(const SchConfig& cfg) {
  size_t total = 0;
  for (int col = 0; col < sch_spr(cfg); ++col) total += size_t(sch_nb(cfg, col));
  return total * size_t(sch_sr(cfg));
}

uint64_t group_bits(uint64_t candidate_mask) {
  uint64_t out = 0;
  for (size_t index = 0; index < candidates.size(); ++index)
    if (candidate_mask >> index & 1) out |= 1ull << candidates[index]->group;
  return out;
}

bool block_matches(const DecodeExpect& candidate, int64_t key, int mode, const svBitVecVal* pix) {
  auto found = candidate.blocks.find(key);
  if (found == candidate.blocks.end() || found->second.mode != mode) return false;
  for (int i = 0; i < 16; ++i)
    if (pix[i] != found->second.recon[i]) return false;
  return true;
}

void describe_decoder_mismatch(int slice, int n, int mode, const svBitVecVal* pix) {
  const DecodeExpect& newest = *candidates.back();
  auto found = newest.blocks.find(block_key(slice, n));
  if (found == newest.blocks.end()) {
    fail("decoder reconstructed slice %d block %d, which no expected frame holds", slice, n);
    return;
  }
  const BlockInfo& want = found->second;
  if (mode != want.mode) {
    fail("decoder slice %d block %d: mode %s, model %s", slice, n, mode_name(mode),
         mode_name(want.mode));
    return;
  }
  for (int i = 0; i < 16; ++i)
    if (pix[i] != want.recon[i]) {
      int got[3];
      int model[3];
      unpack(pix[i], got);
      unpack(want.recon[i], model);
      fail("decoder slice %d block %d (%s) pixel %d: YCoCg %d %d %d, model %d %d %d", slice, n,
           mode_name(mode), i, got[0], got[1], got[2], model[0], model[1], model[2]);
      return;
    }
  fail("decoder slice %d block %d matches a different expected frame than the rest of its "
       "slice or frame", slice, n);
}

uint64_t decoder_bound_blocks = 0;

// A decoded block must keep the error bound against the source of one of
// the frames it may come from. Frames whose source is unknown, such as
// memory loaded by other means, are left out.
void check_decoder_bound(uint64_t allowed, int slice, int n, int mode, int qp,
                         const svBitVecVal* pix) {
  const EncodeExpect* first = nullptr;
  BoundMiss first_miss;
  for (size_t index = 0; index < candidates.size(); ++index) {
    if (!(allowed >> index & 1) || !candidates[index]->source) continue;
    const EncodeExpect& frame = *candidates[index]->source;
    BoundMiss miss;
    if (within_bound(frame, slice, n, mode, qp, pix, miss)) {
      count(kCheckDecBound, 48);
      ++decoder_bound_blocks;
      return;
    }
    if (!first) {
      first = &frame;
      first_miss = miss;
    }
  }
  if (!first) return;
  count(kCheckDecBound, 48);
  ++decoder_bound_blocks;
  fail("decoder slice %d block %d pixel %d component %d: %s at QP %d reconstructs %d from %d "
       "of frame %d, error %d above the bound %d",
       slice, n, first_miss.pixel, first_miss.comp, mode_name(mode), qp, first_miss.recon,
       first_miss.source, first->id, std::abs(first_miss.recon - first_miss.source),
       first_miss.bound);
}

void decoder_block(int slice, int n, int mode, int qp, const svBitVecVal* pix) {
  if (candidates.empty()) {
    fail("decoder reconstructed slice %d block %d while no frame was expected", slice, n);
    return;
  }
  DecodeFrame& frame = decode_frame;
  const uint64_t all = candidates.size() >= 64 ? ~0ull : (1ull << candidates.size()) - 1;
  if (frame.open && slice == 0 && n == 0) {
    if (!frame.failed)
      fail("decoder started a frame after %zu blocks of the previous one", frame.blocks);
    report_decode_frame(frame);
    frame.open = false;
  }
  if (!frame.open) {
    frame = DecodeFrame();
    frame.open = true;
    frame.groups = group_bits(all);
  }
  const int64_t key = block_key(slice, n);
  count(kCheckDecRec);
  if (frame.seen[key]) fail("decoder reconstructed slice %d block %d twice in one frame", slice, n);
  frame.seen[key] = true;
  ++frame.blocks;

  uint64_t match = 0;
  for (size_t index = 0; index < candidates.size(); ++index)
    if (block_matches(*candidates[index], key, mode, pix)) match |= 1ull << index;
  if (!(match >> (candidates.size() - 1) & 1)) {
    auto newest = candidates.back()->blocks.find(key);
    if (newest != candidates.back()->blocks.end()) ++frame.differ[newest->second.mode % 5];
  }
  auto slice_mask = frame.slices.find(slice);
  if (slice_mask == frame.slices.end()) slice_mask = frame.slices.emplace(slice, all).first;
  check_decoder_bound(match ? match : slice_mask->second, slice, n, mode, qp, pix);
  const uint64_t narrowed = slice_mask->second & match;
  const uint64_t groups = frame.groups & group_bits(narrowed);
  if (narrowed == 0 || groups == 0) {
    if (!frame.failed) describe_decoder_mismatch(slice, n, mode, pix);
    frame.failed = true;
  } else {
    slice_mask->second = narrowed;
    frame.groups = groups;
  }

  // The frame closes when its one remaining geometry has all its blocks.
  if (__builtin_popcountll(frame.groups) == 1) {
    const int group = __builtin_ctzll(frame.groups);
    for (const auto& candidate : candidates)
      if (candidate->group == group) {
        if (frame.blocks >= frame_blocks(candidate->cfg)) {
          ++decoded_rec_frames;
          report_decode_frame(frame);
          frame.open = false;
        }
        break;
      }
  }
}

bool rect_equal(const Image& frame, const DecodeExpect& candidate, int x0, int y0, int width,
                int height) {
  for (int y = y0; y < y0 + height; ++y)
    for (int x = x0; x < x0 + width; ++x)
      if (frame.at(x, y) != candidate.rgb[size_t(y) * candidate.cfg.frame_w + x]) return false;
  return true;
}

// Every slice row must equal one candidate of the group throughout, since
// reads and writes are ordered per slice row.
bool frame_matches_group(const Image& frame, int group, bool& newest) {
  const DecodeExpect& newest_candidate = *candidates.back();
  newest = newest_candidate.group == group;
  const SchConfig* cfg = nullptr;
  for (const auto& candidate : candidates)
    if (candidate->group == group) cfg = &candidate->cfg;
  for (int row = 0; row < sch_sr(*cfg); ++row) {
    const int y0 = row * cfg->slice_h;
    bool any = false;
    for (const auto& candidate : candidates)
      if (candidate->group == group &&
          rect_equal(frame, *candidate, 0, y0, cfg->frame_w, cfg->slice_h)) {
        any = true;
        break;
      }
    if (!any) return false;
    if (newest && !rect_equal(frame, newest_candidate, 0, y0, cfg->frame_w, cfg->slice_h))
      newest = false;
  }
  return true;
}

}  // namespace

void expect_encode(const std::shared_ptr<EncodeExpect>& frame) {
  encode_queue.push_back(frame);
  encode_frames[frame->id] = frame;
}

void reset_scoreboards() {
  encode_queue.clear();
  decode_frame = DecodeFrame();
}

const std::vector<std::shared_ptr<DecodeExpect>>& decode_candidates() { return candidates; }

void check_output_frame(const Image& frame, uint64_t first_cycle, uint64_t last_cycle) {
  last_frame_first = first_cycle;
  last_frame_last = last_cycle;

  // In 8-bit mode the two upper bits of every field are zero.
  for (const auto& candidate : candidates)
    if (candidate->cfg.frame_w == frame.width && candidate->cfg.frame_h == frame.height) {
      const uint32_t mask = sample_mask(candidate->cfg.depth);
      size_t outside = 0;
      for (uint32_t pixel : frame.pixels)
        if (pixel & ~mask) ++outside;
      if (outside)
        fail("decoded frame of %dx%d: %zu pixels out of the %d-bit range", frame.width,
             frame.height, outside, candidate->cfg.depth);
      break;
    }

  bool newest = false;
  for (int group = 0; group < kGroups; ++group) {
    bool dims = false;
    for (const auto& candidate : candidates)
      if (candidate->group == group && candidate->cfg.frame_w == frame.width &&
          candidate->cfg.frame_h == frame.height)
        dims = true;
    if (dims && frame_matches_group(frame, group, newest)) {
      count(kCheckFrame);
      count(kCheckPixel, uint64_t(frame.width) * frame.height);
      last_frame_newest = newest;
      return;
    }
  }
  last_frame_newest = false;

  // Report against the newest candidate of the frame's size.
  const DecodeExpect* want = nullptr;
  for (const auto& candidate : candidates)
    if (candidate->cfg.frame_w == frame.width && candidate->cfg.frame_h == frame.height)
      want = candidate.get();
  if (!want) {
    fail("decoded frame of %dx%d matches no expected size", frame.width, frame.height);
    return;
  }
  size_t wrong = 0;
  int first_x = -1;
  int first_y = -1;
  for (int y = 0; y < frame.height; ++y)
    for (int x = 0; x < frame.width; ++x)
      if (frame.at(x, y) != want->rgb[size_t(y) * frame.width + x]) {
        if (wrong++ == 0) {
          first_x = x;
          first_y = y;
        }
      }
  if (wrong == 0) {
    fail("decoded frame mixes slices of different expected frames");
    return;
  }
  const uint32_t got = frame.at(first_x, first_y);
  const uint32_t model = want->rgb[size_t(first_y) * frame.width + first_x];
  fail("decoded frame of %dx%d: %zu pixels differ from the model, first at x %d y %d: RGB %u %u "
       "%u, model %u %u %u",
       frame.width, frame.height, wrong, first_x, first_y, got & 0x3FF, got >> 10 & 0x3FF,
       got >> 20 & 0x3FF, model & 0x3FF, model >> 10 & 0x3FF, model >> 20 & 0x3FF);
}

}  // namespace tb

using namespace tb;

// =============================================================================
// Entry points: configuration
// =============================================================================

extern "C" void tb_start(int seed, int has_10bit, int has_bp, const char* images) {
  rng().reseed(uint64_t(seed));
  build().has_10bit = has_10bit;
  build().has_bp = has_bp;
  set_image_folder(images);
  working_config() = SchConfig();
}

extern "C" void tb_cfg(int frame_w, int frame_h, int slice_w, int slice_h, int depth10, int bpp,
                       int qp_init, int fm_base, int partial, int col0, int col1, int row0,
                       int row1) {
  SchConfig& cfg = working_config();
  cfg.frame_w = frame_w;
  cfg.frame_h = frame_h;
  cfg.slice_w = slice_w;
  cfg.slice_h = slice_h;
  cfg.depth = depth10 ? 10 : 8;
  cfg.bpp = bpp;
  cfg.qp_init = qp_init;
  cfg.fm_base = uint32_t(fm_base) & ~15u;
  cfg.partial = partial;
  cfg.win_col0 = col0;
  cfg.win_col1 = col1;
  cfg.win_row0 = row0;
  cfg.win_row1 = row1;
  cfg.has_10bit = build().has_10bit;
  cfg.has_bp = build().has_bp;
}

// Entry index of the QP table, as written to QP_TABLE[index]
extern "C" void tb_cfg_qp_entry(int index, int threshold, int qp) {
  SchConfig& cfg = working_config();
  cfg.th[index] = int16_t(threshold);
  cfg.qp[index] = uint8_t(qp);
}

extern "C" void tb_set_mode_mask(int mask) { mode_mask() = unsigned(mask); }

extern "C" int tb_cfg_legal() { return sch_config_legal(working_config(), nullptr) ? 1 : 0; }

extern "C" int tb_cfg_slice_bytes() { return sch_slice_bytes(working_config()); }

extern "C" int tb_cfg_forced_reserve() { return sch_rf(working_config()); }

extern "C" int tb_cfg_slices() {
  return sch_spr(working_config()) * sch_sr(working_config());
}

extern "C" void tb_require_midpoint(int on) { require_midpoint = on; }

// =============================================================================
// Entry points: frames
// =============================================================================

// Queues one input frame of the window of the working configuration. With
// refused set, or when the configuration is illegal, nothing may be written.
extern "C" int tb_src_frame(const char* spec, int seed, int fault, int arg0, int arg1,
                            int refused) {
  SchConfig cfg = working_config();
  cfg.mode_mask = mode_mask();
  const int width = window_width(cfg);
  const int height = window_height(cfg);
  if (width <= 0 || height <= 0 || width % 4 != 0) {
    fail("cannot send a frame of %dx%d for %s", width, height, describe(cfg).c_str());
    return -1;
  }
  const Image sent = make_image(spec, width, height, cfg.depth, uint64_t(seed));
  auto frame = std::make_shared<EncodeExpect>();
  frame->id = queue_frame(sent, fault, arg0, arg1, uint64_t(seed), frame->source);
  frame->cfg = cfg;
  if (refused || !sch_config_legal(cfg, nullptr)) return frame->id;

  std::vector<BlockInfo> blocks;
  try {
    sch_encode(cfg, frame->source.pixels, frame->image, &blocks);
  } catch (const std::exception& error) {
    fail("model refused frame %d (%s): %s", frame->id, describe(cfg).c_str(), error.what());
    return frame->id;
  }
  for (const BlockInfo& info : blocks) frame->blocks[block_key(info.slice, info.n)] = info;
  expect_encode(frame);

  const int spr = sch_spr(cfg);
  const uint32_t bytes = uint32_t(sch_slice_bytes(cfg));
  const int col0 = cfg.partial ? cfg.win_col0 : 0;
  const int col1 = cfg.partial ? cfg.win_col1 : spr - 1;
  const int row0 = cfg.partial ? cfg.win_row0 : 0;
  const int row1 = cfg.partial ? cfg.win_row1 : sch_sr(cfg) - 1;
  for (int row = row0; row <= row1; ++row)
    allow_writes(cfg.fm_base + uint32_t(row * spr + col0) * bytes, uint32_t(col1 - col0 + 1) * bytes);
  return frame->id;
}

// Compares every slice region the frame writes with the model's image and
// returns the number of slices that differ.
extern "C" int tb_check_memory(int id) {
  auto found = encode_frames.find(id);
  if (found == encode_frames.end()) {
    fail("no encoded frame %d to compare", id);
    return 1;
  }
  const EncodeExpect& frame = *found->second;
  const SchConfig& cfg = frame.cfg;
  const int spr = sch_spr(cfg);
  const int bytes = sch_slice_bytes(cfg);
  int bad = 0;
  for (int row = 0; row < sch_sr(cfg); ++row)
    for (int col = 0; col < spr; ++col) {
      if (cfg.partial && (col < cfg.win_col0 || col > cfg.win_col1 || row < cfg.win_row0 ||
                          row > cfg.win_row1))
        continue;
      const int slice = row * spr + col;
      const uint32_t base = cfg.fm_base + uint32_t(slice) * uint32_t(bytes);
      int wrong = 0;
      int first = -1;
      for (int offset = 0; offset < bytes; ++offset)
        if (memory().read(base + uint32_t(offset)) != frame.image[size_t(slice) * bytes + offset]) {
          if (wrong++ == 0) first = offset;
        }
      count(kCheckMemory);
      if (wrong) {
        ++bad;
        fail("frame %d slice %d at 0x%08x: %d of %d bytes differ from the model, first at byte "
             "%d (0x%02x, model 0x%02x)",
             id, slice, base, wrong, bytes, first, memory().read(base + uint32_t(first)),
             frame.image[size_t(slice) * bytes + first]);
      }
    }
  return bad;
}

// Frames whose encoder reconstruction is not yet complete
extern "C" int tb_enc_pending() { return int(encode_queue.size()); }

// Modes of the model's coding of frame id, one bit for each
extern "C" int tb_enc_modes(int id) {
  auto found = encode_frames.find(id);
  if (found == encode_frames.end()) {
    fail("no encoded frame %d to list the modes of", id);
    return 0;
  }
  int modes = 0;
  for (const auto& block : found->second->blocks) modes |= 1 << block.second.mode;
  return modes;
}

// Smallest budget any slice of frame id has left for its last block once
// the tail reserve is set aside, B - T - U(NB - 1), from the model's costs
extern "C" int tb_enc_last_headroom(int id) {
  auto found = encode_frames.find(id);
  if (found == encode_frames.end()) {
    fail("no encoded frame %d to measure", id);
    return -1;
  }
  const EncodeExpect& frame = *found->second;
  const SchConfig& cfg = frame.cfg;
  const int spr = sch_spr(cfg);
  int least = sch_budget(cfg);
  for (int slice = 0; slice < spr * sch_sr(cfg); ++slice) {
    const int blocks = sch_nb(cfg, slice % spr);
    int used = 0;
    for (int n = 0; n + 1 < blocks; ++n) {
      auto block = frame.blocks.find(block_key(slice, n));
      if (block == frame.blocks.end()) {
        fail("frame %d holds no block %d of slice %d", id, n, slice);
        return -1;
      }
      used += block->second.bits;
    }
    least = std::min(least, sch_budget(cfg) - sch_tail(cfg) - used);
  }
  return least;
}

// Loads the model's encoding of an image straight into frame memory, as
// memory filled by other means. Returns the set of modes used.
int tb::load_coded(const SchConfig& cfg, const Image& image, std::vector<BlockInfo>* blocks) {
  std::vector<uint8_t> mem;
  std::vector<BlockInfo> coded;
  sch_encode(cfg, image.pixels, mem, &coded);
  memory().load(cfg.fm_base, mem);
  int modes = 0;
  for (const BlockInfo& info : coded) modes |= 1 << info.mode;
  if (blocks) *blocks = std::move(coded);
  return modes;
}

extern "C" int tb_mem_load(const char* spec, int seed, int mask) {
  SchConfig cfg = working_config();
  cfg.partial = false;
  cfg.mode_mask = unsigned(mask);
  cfg.has_bp = true;
  const Image image = make_image(spec, cfg.frame_w, cfg.frame_h, cfg.depth, uint64_t(seed));
  return load_coded(cfg, image);
}

// Corrupts the slice data, bytes 0 to B/8 - 1 of each slice, of the working
// configuration's frame in memory. Kind 0 flips amount bits, kind 1 writes a
// run of random bytes into each of amount slices, kind 2 zeroes each of
// amount slices from a random slot that holds data to its end, kind 3 fills
// amount slices with random bytes, and kind 4 zeroes slot 0 of one slice and
// sets the rest of its data to ones, which overruns. With components set,
// only the slots that the model's slot model gives to Y, Co and Cg in the
// clean frame are touched, so the block lengths of midpoint and
// flat/two-color blocks stay as they were. Returns the bytes changed.
extern "C" int tb_mem_corrupt(int kind, int amount, int seed, int components) {
  const SchConfig cfg = working_config();
  const int slices = sch_spr(cfg) * sch_sr(cfg);
  const uint32_t slice_bytes = uint32_t(sch_slice_bytes(cfg));
  const int data_bytes = sch_budget(cfg) / 8;
  const size_t size = size_t(slices) * slice_bytes;
  std::vector<uint8_t> mem = memory().snapshot(cfg.fm_base, size);
  const std::vector<uint8_t> clean = mem;
  Random random(uint64_t(seed) ^ 0xC0DEull);

  // Bytes that may change, per slice
  std::vector<std::vector<int>> targets{size_t(slices)};
  std::vector<BlockInfo> blocks;
  if (components) {
    std::vector<uint32_t> rgb;
    bool overrun = false;
    sch_decode(cfg, mem, rgb, &blocks, &overrun);
    if (overrun) fail("the clean frame to corrupt already overruns in the model");
  }
  for (int slice = 0; slice < slices; ++slice) {
    std::vector<int>& bytes = targets[size_t(slice)];
    if (!components) {
      for (int byte = 0; byte < data_bytes; ++byte) bytes.push_back(byte);
      continue;
    }
    std::vector<BlockInfo> own;
    for (const BlockInfo& info : blocks)
      if (info.slice == slice) own.push_back(info);
    std::sort(own.begin(), own.end(),
              [](const BlockInfo& a, const BlockInfo& b) { return a.n < b.n; });
    SchSlotTrace trace;
    sch_slot_model(cfg, own, &trace);
    for (size_t slot = 0; slot < trace.owner.size(); ++slot)
      if (trace.owner[slot] >= 1)
        for (int byte = 0; byte < 6; ++byte) bytes.push_back(int(6 * slot) + byte);
  }

  auto write_random = [&](int slice, size_t from, size_t to) {
    const std::vector<int>& bytes = targets[size_t(slice)];
    for (size_t index = from; index < to && index < bytes.size(); ++index)
      mem[size_t(slice) * slice_bytes + size_t(bytes[index])] = uint8_t(random.below(256));
  };
  switch (kind) {
    case 0:
      for (int flip = 0; flip < amount; ++flip) {
        const int slice = random.below(slices);
        const std::vector<int>& bytes = targets[size_t(slice)];
        if (bytes.empty()) continue;
        const int byte = bytes[size_t(random.below(int(bytes.size())))];
        mem[size_t(slice) * slice_bytes + size_t(byte)] ^= uint8_t(1u << random.below(8));
      }
      break;
    case 1:
      for (int round = 0; round < amount; ++round) {
        const int slice = random.below(slices);
        const size_t from = size_t(random.below(int(targets[size_t(slice)].size())));
        write_random(slice, from, from + 1 + size_t(random.below(64)));
      }
      break;
    case 2:
      for (int round = 0; round < amount; ++round) {
        const int slice = random.below(slices);
        const size_t at = size_t(slice) * slice_bytes;
        std::vector<int> filled;
        for (int byte : targets[size_t(slice)])
          if (mem[at + size_t(byte)] != 0) filled.push_back(byte);
        if (filled.empty()) continue;
        const int pick = filled[size_t(random.below(int(filled.size())))];
        for (int byte : targets[size_t(slice)])
          if (byte >= pick - pick % 6) mem[at + size_t(byte)] = 0;
      }
      break;
    case 3:
      for (int round = 0; round < amount; ++round) {
        const int slice = random.below(slices);
        write_random(slice, 0, targets[size_t(slice)].size());
      }
      break;
    default: {
      // Slot 0 is the header's, so the first blocks read as transform, and
      // every component group is then an escape code.
      const size_t at = size_t(random.below(slices)) * slice_bytes;
      for (int byte = 0; byte < data_bytes; ++byte) mem[at + size_t(byte)] = byte < 6 ? 0 : 0xFF;
    }
  }

  int changed = 0;
  for (size_t index = 0; index < size; ++index)
    if (mem[index] != clean[index]) ++changed;
  memory().load(cfg.fm_base, mem);
  return changed;
}

// Adds the model's decoding of frame memory, as the decoder will read it
// with the working format, to the acceptable output frames. Returns bit 0
// for a parse overrun and bit 1 for an unsupported block prediction.
extern "C" int tb_dec_expect(int clear) {
  if (clear) {
    candidates.clear();
    clear_allowed_reads();
  }
  auto candidate = std::make_shared<DecodeExpect>();
  candidate->id = next_candidate++;
  candidate->cfg = working_config();
  candidate->cfg.partial = false;
  candidate->cfg.has_bp = build().has_bp;
  const SchConfig& cfg = candidate->cfg;
  if (!sch_config_legal(cfg, nullptr)) {
    fail("cannot expect a decoded frame of the illegal format %s", describe(cfg).c_str());
    return 0;
  }
  const size_t size = size_t(sch_spr(cfg)) * sch_sr(cfg) * size_t(sch_slice_bytes(cfg));
  const std::vector<uint8_t> mem = memory_as_read(cfg.fm_base, size);
  std::vector<BlockInfo> blocks;
  sch_decode(cfg, mem, candidate->rgb, &blocks, &candidate->overrun, &candidate->bp_unsupported);
  for (const BlockInfo& info : blocks) candidate->blocks[block_key(info.slice, info.n)] = info;

  // The source is known when memory holds exactly the model's image of a
  // full frame in this format.
  for (auto entry = encode_frames.rbegin(); entry != encode_frames.rend(); ++entry) {
    const EncodeExpect& frame = *entry->second;
    if (!frame.cfg.partial && same_format(frame.cfg, cfg) && frame.image == mem) {
      candidate->source = entry->second;
      break;
    }
  }

  // A new format takes the lowest group that no candidate holds, which keeps
  // every group inside the mask however often the candidates are cleared.
  uint64_t used = 0;
  candidate->group = -1;
  for (const auto& other : candidates) {
    used |= 1ull << other->group;
    if (same_format(other->cfg, cfg)) candidate->group = other->group;
  }
  if (candidate->group < 0) candidate->group = __builtin_ctzll(~used);
  if (candidates.size() >= kMaxCandidates) candidates.erase(candidates.begin());
  candidates.push_back(candidate);
  allow_reads(cfg.fm_base, uint32_t(size));
  return (candidate->overrun ? 1 : 0) | (candidate->bp_unsupported ? 2 : 0);
}

// As tb_dec_expect, with the slices that encoded frame id will write taken
// from the model, so the candidate exists before the encoder writes them.
extern "C" int tb_dec_expect_frame(int id, int clear) {
  auto found = encode_frames.find(id);
  if (found == encode_frames.end()) {
    fail("no encoded frame %d to expect", id);
    return 0;
  }
  const EncodeExpect& frame = *found->second;
  const SchConfig saved = working_config();
  working_config() = frame.cfg;
  working_config().partial = false;
  const SchConfig& cfg = frame.cfg;
  const int spr = sch_spr(cfg);
  const uint32_t bytes = uint32_t(sch_slice_bytes(cfg));
  std::vector<std::pair<uint32_t, uint8_t>> undo;
  for (int row = 0; row < sch_sr(cfg); ++row)
    for (int col = 0; col < spr; ++col) {
      if (cfg.partial && (col < cfg.win_col0 || col > cfg.win_col1 || row < cfg.win_row0 ||
                          row > cfg.win_row1))
        continue;
      const uint32_t slice = uint32_t(row * spr + col);
      for (uint32_t offset = 0; offset < bytes; ++offset) {
        const uint32_t address = cfg.fm_base + slice * bytes + offset;
        undo.emplace_back(address, memory().read(address));
        memory().write(address, frame.image[slice * bytes + offset]);
      }
    }
  const int flags = tb_dec_expect(clear);
  for (auto entry = undo.rbegin(); entry != undo.rend(); ++entry)
    memory().write(entry->first, entry->second);
  working_config() = saved;
  return flags;
}

// Whether the last decoded frame equals the newest expected frame throughout
extern "C" int tb_dec_last_newest() { return last_frame_newest ? 1 : 0; }

extern "C" int tb_dec_rec_frames() { return int(decoded_rec_frames); }

// Decoder blocks judged against the source of the frame they decode
extern "C" int tb_dec_bound_blocks() { return int(decoder_bound_blocks); }

extern "C" int tb_dec_rec_open() { return decode_frame.open ? 1 : 0; }

// Cycle of the first (which 0) or last (which 1) beat of the last decoded frame
extern "C" int tb_dec_frame_cycle(int which) {
  return int(which ? last_frame_last : last_frame_first);
}

// =============================================================================
// Entry points: reconstruction monitors
// =============================================================================

extern "C" void tb_rec(int side, int slice, int n, int mode, int qp, const svBitVecVal* pix) {
  if (side == 0)
    encoder_block(slice, n, mode, qp, pix);
  else
    decoder_block(slice, n, mode, qp, pix);
}

// =============================================================================
// Entry points: reset and report
// =============================================================================

extern "C" int tb_panel_frames();

// A reset can cut a frame whose blocks were all reconstructed but whose
// output had not yet left, so the frame counts are brought level.
extern "C" void tb_reset_models() {
  reset_source();
  reset_panel();
  reset_axi();
  reset_scoreboards();
  decoded_rec_frames = uint64_t(tb_panel_frames());
}

extern "C" void tb_fail(const char* message) { fail("%s", message); }

extern "C" void tb_note(const char* message) { note("%s", message); }

extern "C" void tb_count_register() { count(kCheckRegister); }

extern "C" int tb_checks(int which) {
  return which >= 0 && which < kCheckCount ? int(std::min<uint64_t>(checks[which], 0x7FFFFFFF)) : -1;
}

extern "C" int tb_axi_stat(int which);

extern "C" int tb_report() {
  uint64_t total = 0;
  std::string line;
  for (int check = 0; check < kCheckCount; ++check) {
    total += checks[check];
    char part[64];
    std::snprintf(part, sizeof part, "%s%s %llu", check ? ", " : "", kCheckNames[check],
                  static_cast<unsigned long long>(checks[check]));
    line += part;
  }
  std::printf("checks: %s\n", line.c_str());
  std::printf("memory: %d write bursts, %d read bursts, at most %d writes and %d reads open, "
              "%d error responses, %d error read beats\n",
              tb_axi_stat(0), tb_axi_stat(1), tb_axi_stat(6), tb_axi_stat(7), tb_axi_stat(4),
              tb_axi_stat(5));
  for (const KnownIssue& issue : known_issues())
    std::printf("excused failures of \"%s\": %llu\n", issue.expectation.c_str(),
                static_cast<unsigned long long>(issue.excused));
  if (total == 0) fail("the test checked nothing");
  std::fflush(stdout);
  return int(std::min<uint64_t>(errors, 0x7FFFFFFF));
}
