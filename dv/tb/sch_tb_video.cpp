// =============================================================================
// sch_tb_video.cpp : test images, pixel source and panel models
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <fstream>

#include "sch_tb.h"
#include "svdpi.h"

namespace tb {

// =============================================================================
// Images
// =============================================================================

namespace {

std::string image_folder = "build/tb/images";

int scale_sample(int value, int from_max, int depth) {
  const int to_max = (1 << depth) - 1;
  return (value * to_max * 2 + from_max) / (2 * from_max);
}

bool read_token(std::istream& in, int& value) {
  char c = 0;
  while (in.get(c)) {
    if (c == '#') {
      std::string skip;
      std::getline(in, skip);
    } else if (!isspace(static_cast<unsigned char>(c))) {
      break;
    }
  }
  if (!in) return false;
  std::string digits(1, c);
  while (in.get(c) && isdigit(static_cast<unsigned char>(c))) digits += c;
  value = std::atoi(digits.c_str());
  return !digits.empty() && isdigit(static_cast<unsigned char>(digits[0]));
}

// Reads a binary PPM and tiles it over the requested size.
bool load_ppm(const std::string& path, Image& out) {
  std::ifstream in(path, std::ios::binary);
  char magic[2] = {0, 0};
  in.read(magic, 2);
  int width = 0;
  int height = 0;
  int maxval = 0;
  if (!in || magic[0] != 'P' || magic[1] != '6' || !read_token(in, width) ||
      !read_token(in, height) || !read_token(in, maxval) || width <= 0 || height <= 0 ||
      maxval <= 0 || maxval > 65535) {
    fail("cannot read PPM image %s", path.c_str());
    return false;
  }
  const int bytes = maxval < 256 ? 1 : 2;
  std::vector<unsigned char> raw(size_t(width) * height * 3 * bytes);
  in.read(reinterpret_cast<char*>(raw.data()), std::streamsize(raw.size()));
  if (!in) {
    fail("PPM image %s is cut short", path.c_str());
    return false;
  }
  for (int y = 0; y < out.height; ++y)
    for (int x = 0; x < out.width; ++x) {
      const size_t index = (size_t(y % height) * width + size_t(x % width)) * 3;
      int sample[3];
      for (int c = 0; c < 3; ++c) {
        const size_t at = (index + c) * bytes;
        const int value = bytes == 1 ? raw[at] : raw[at] << 8 | raw[at + 1];
        sample[c] = scale_sample(value, maxval, out.depth);
      }
      out.at(x, y) = pack_rgb(sample[0], sample[1], sample[2]);
    }
  return true;
}

uint32_t random_pixel(Random& rng, int depth) {
  const int top = 1 << depth;
  return pack_rgb(rng.below(top), rng.below(top), rng.below(top));
}

}  // namespace

uint32_t pack_rgb(int r, int g, int b) {
  return uint32_t(r) | uint32_t(g) << 10 | uint32_t(b) << 20;
}

uint32_t sample_mask(int depth) {
  const uint32_t one = depth == 10 ? 0x3FFu : 0xFFu;
  return one | one << 10 | one << 20;
}

void set_image_folder(const std::string& folder) { image_folder = folder; }

Image blank_image(int width, int height, int depth) {
  Image image;
  image.width = width;
  image.height = height;
  image.depth = depth;
  image.pixels.assign(size_t(width) * height, 0);
  return image;
}

Image make_image(const std::string& spec, int width, int height, int depth, uint64_t seed) {
  Image image = blank_image(width, height, depth);
  Random rng(seed);
  const int top = (1 << depth) - 1;

  if (spec.rfind("ppm:", 0) == 0) {
    load_ppm(image_folder + "/" + spec.substr(4) + ".ppm", image);
  } else if (spec == "noise") {
    for (uint32_t& pixel : image.pixels) pixel = random_pixel(rng, depth);
  } else if (spec == "extremes") {
    for (uint32_t& pixel : image.pixels)
      pixel = pack_rgb(rng.below(2) * top, rng.below(2) * top, rng.below(2) * top);
  } else if (spec == "flat") {
    const uint32_t colour = random_pixel(rng, depth);
    for (uint32_t& pixel : image.pixels) pixel = colour;
  } else if (spec == "flatblocks" || spec == "twoblocks") {
    // Every 8x2 block holds one or two colours.
    for (int y = 0; y < height; y += 2)
      for (int x = 0; x < width; x += 8) {
        const uint32_t colour0 = random_pixel(rng, depth);
        const uint32_t colour1 = spec == "flatblocks" ? colour0 : random_pixel(rng, depth);
        for (int line = 0; line < 2 && y + line < height; ++line)
          for (int column = 0; column < 8; ++column)
            image.at(x + column, y + line) = rng.below(2) ? colour1 : colour0;
      }
  } else if (spec == "ramps") {
    for (int y = 0; y < height; ++y)
      for (int x = 0; x < width; ++x)
        image.at(x, y) = pack_rgb(x * top / std::max(1, width - 1),
                                  y * top / std::max(1, height - 1),
                                  (x + y) * top / std::max(1, width + height - 2));
  } else if (spec == "mixed") {
    // Bands of noise, flat colour, two colours and ramps
    for (int y = 0; y < height; ++y) {
      const int band = (y / 2) % 4;
      const uint32_t colour0 = pack_rgb(top / 3, top / 2, top / 5);
      const uint32_t colour1 = pack_rgb(top, top / 7, 0);
      for (int x = 0; x < width; ++x) {
        uint32_t pixel = 0;
        switch (band) {
          case 0: pixel = random_pixel(rng, depth); break;
          case 1: pixel = colour0; break;
          case 2: pixel = (x / 3 + y) % 2 ? colour1 : colour0; break;
          default: pixel = pack_rgb(x * top / std::max(1, width - 1), top - y % (top + 1), 0);
        }
        image.at(x, y) = pixel;
      }
    }
  } else if (spec.rfind("lastedge:", 0) == 0) {
    // Noise of a tenth of full scale around mid-grey costs the predictive
    // modes more than the block budget at low QP, so the slice runs short
    // before its last block, which holds a black and white edge.
    int slice_w = 0;
    int slice_h = 0;
    if (std::sscanf(spec.c_str(), "lastedge:%d:%d", &slice_w, &slice_h) != 2 || slice_w < 8 ||
        slice_h < 2) {
      fail("image %s names no slice size", spec.c_str());
      return image;
    }
    const int middle = 1 << (depth - 1);
    const int swing = top / 10;
    auto sample = [&]() { return middle - swing + rng.below(2 * swing + 1); };
    for (uint32_t& pixel : image.pixels) pixel = pack_rgb(sample(), sample(), sample());
    for (int y0 = 0; y0 + slice_h <= height; y0 += slice_h)
      for (int x0 = 0; x0 < width; x0 += slice_w) {
        const int last_x = std::min(x0 + slice_w, width) - 8;
        for (int y = y0 + slice_h - 2; y < y0 + slice_h; ++y)
          for (int column = 0; column < 8; ++column)
            image.at(last_x + column, y) = column < 4 ? 0 : pack_rgb(top, top, top);
      }
  } else {
    fail("unknown image %s", spec.c_str());
  }
  return image;
}

// =============================================================================
// Pixel source
// =============================================================================

namespace {

constexpr int kSof = 1;
constexpr int kEol = 2;

struct Beat {
  uint32_t pixel[4];
  uint8_t user;
  bool eight_bit;
  int frame;  // -1 for beats outside a frame
  bool first;
  bool last;
  int x;
  int y;
};

struct Source {
  std::deque<Beat> beats;
  bool valid = false;
  Beat current{};
  int gap = 0;
  int next_id = 1;
  std::map<int, uint64_t> first_cycle;
  std::map<int, uint64_t> last_cycle;
  uint64_t accepted = 0;

  // Clocks a beat of a frame waited for ready, and the longest wait
  uint64_t stalled = 0;
  uint64_t stalls = 0;
  uint64_t run = 0;
  uint64_t longest = 0;
  int longest_x = 0;
  int longest_y = 0;
};

Source& source() {
  static Source instance;
  return instance;
}

Beat make_beat(const Image& image, int x, int y, int user, int frame) {
  Beat beat{};
  for (int p = 0; p < 4; ++p) beat.pixel[p] = image.at(x + p, y);
  beat.user = uint8_t(user);
  beat.eight_bit = image.depth == 8;
  beat.frame = frame;
  beat.x = x;
  beat.y = y;
  return beat;
}

Beat junk_beat(Random& rng, int depth, int user) {
  Beat beat{};
  for (uint32_t& pixel : beat.pixel) pixel = random_pixel(rng, depth);
  beat.user = uint8_t(user);
  beat.eight_bit = depth == 8;
  beat.frame = -1;
  return beat;
}

enum Fault {
  kFaultNone = 0,
  kFaultBeforeSof = 1,  // arg0 junk beats ahead of the SOF
  kFaultAfterFrame = 2, // arg0 junk beats after the last line
  kFaultShortLine = 3,  // line arg0 ends at beat arg1
  kFaultSofEol = 4,     // SOF and EOL on the first beat
  kFaultLongLine = 5,   // line arg0 runs arg1 beats long
  kFaultEarlySof = 6    // frame stops at line arg0, beat arg1
};

}  // namespace

void reset_source() {
  Source& s = source();
  s.beats.clear();
  s.valid = false;
}

// Builds the beats of one frame with its fault and the image the encoder
// should see after repair.
int queue_frame(const Image& sent, int fault, int arg0, int arg1, uint64_t seed, Image& repaired) {
  Source& s = source();
  const int id = s.next_id++;
  const int beats_per_line = sent.width / 4;
  Random rng(seed ^ 0x5EEDF00Dull);
  repaired = sent;
  std::vector<Beat> list;

  if (fault == kFaultBeforeSof)
    for (int index = 0; index < arg0; ++index) list.push_back(junk_beat(rng, sent.depth, rng.below(2) * kEol));

  for (int y = 0; y < sent.height; ++y) {
    int line_beats = beats_per_line;
    if (fault == kFaultShortLine && y == arg0) line_beats = std::min(arg1 + 1, beats_per_line - 1);
    if (fault == kFaultSofEol && y == 0) line_beats = 1;
    if (fault == kFaultEarlySof && y == arg0) {
      for (int b = 0; b < arg1; ++b) list.push_back(make_beat(sent, 4 * b, y, y == 0 && b == 0 ? kSof : 0, id));
      for (int yy = y; yy < sent.height; ++yy)
        for (int x = yy == y ? 4 * arg1 : 0; x < sent.width; ++x) repaired.at(x, yy) = 0;
      break;
    }
    for (int b = 0; b < line_beats; ++b) {
      int user = (y == 0 && b == 0) ? kSof : 0;
      if (b == line_beats - 1 && !(fault == kFaultLongLine && y == arg0)) user |= kEol;
      list.push_back(make_beat(sent, 4 * b, y, user, id));
    }
    if (line_beats < beats_per_line) {
      const uint32_t fill = sent.at(4 * line_beats - 1, y);
      for (int x = 4 * line_beats; x < sent.width; ++x) repaired.at(x, y) = fill;
    }
    if (fault == kFaultLongLine && y == arg0)
      for (int extra = 0; extra < arg1; ++extra)
        list.push_back(junk_beat(rng, sent.depth, extra == arg1 - 1 ? kEol : 0));
  }

  if (fault == kFaultAfterFrame)
    for (int index = 0; index < arg0; ++index) list.push_back(junk_beat(rng, sent.depth, rng.below(2) * kEol));

  bool first = true;
  for (Beat& beat : list)
    if (beat.frame == id) {
      beat.first = first;
      first = false;
    }
  for (auto beat = list.rbegin(); beat != list.rend(); ++beat)
    if (beat->frame == id) {
      beat->last = true;
      break;
    }
  s.beats.insert(s.beats.end(), list.begin(), list.end());
  return id;
}

// Sends beats outside any frame, for example ahead of the first SOF.
void queue_junk(int amount, int depth, uint64_t seed) {
  Random rng(seed);
  for (int index = 0; index < amount; ++index)
    source().beats.push_back(junk_beat(rng, depth, rng.below(3) == 0 ? kEol : 0));
}

}  // namespace tb

using namespace tb;

extern "C" void tb_src_tick(svBit reset, svBit ready, svBit* valid, svBitVecVal* data, int* user) {
  Source& s = source();
  if (!reset && s.valid && !ready && s.current.frame >= 0 && !s.current.first) {
    ++s.stalled;
    if (s.run++ == 0) ++s.stalls;
    if (s.run > s.longest) {
      s.longest = s.run;
      s.longest_x = s.current.x;
      s.longest_y = s.current.y;
    }
  } else {
    s.run = 0;
  }
  if (!reset && s.valid && ready) {
    const Beat& beat = s.current;
    if (beat.first) s.first_cycle[beat.frame] = cycle();
    if (beat.last) s.last_cycle[beat.frame] = cycle();
    ++s.accepted;
    s.valid = false;
  }
  if (!s.valid && !s.beats.empty() && !rng().percent(s.gap)) {
    s.current = s.beats.front();
    s.beats.pop_front();
    s.valid = true;
    // Bits 9:8 of every field are ignored in 8-bit mode, so fill them.
    if (s.current.eight_bit)
      for (uint32_t& pixel : s.current.pixel)
        pixel |= uint32_t(rng().below(4)) << 8 | uint32_t(rng().below(4)) << 18 |
                 uint32_t(rng().below(4)) << 28;
  }
  *valid = s.valid;
  for (int word = 0; word < 4; ++word) data[word] = 0;
  if (s.valid) {
    const uint32_t* p = s.current.pixel;
    data[0] = p[0] | p[1] << 30;
    data[1] = p[1] >> 2 | p[2] << 28;
    data[2] = p[2] >> 4 | p[3] << 26;
    data[3] = p[3] >> 6;
  }
  *user = s.valid ? s.current.user : 0;
}

extern "C" void tb_src_gaps(int percent) { source().gap = percent; }

extern "C" int tb_src_pending() { return int(source().beats.size()) + (source().valid ? 1 : 0); }

extern "C" int tb_src_accepted() { return int(source().accepted); }

// Cycle of the first (which 0) or last (which 1) accepted beat of a frame
extern "C" int tb_src_frame_cycle(int id, int which) {
  const auto& table = which ? source().last_cycle : source().first_cycle;
  auto found = table.find(id);
  return found == table.end() ? -1 : int(found->second);
}

// Prints where the encoder held beats inside frames, then starts afresh.
extern "C" void tb_src_stall_report() {
  Source& s = source();
  note("input held for %llu clocks in %llu waits inside frames, the longest %llu clocks at "
       "line %d pixel %d",
       static_cast<unsigned long long>(s.stalled), static_cast<unsigned long long>(s.stalls),
       static_cast<unsigned long long>(s.longest), s.longest_y, s.longest_x);
  s.stalled = s.stalls = s.run = s.longest = 0;
}

extern "C" void tb_src_junk(int amount, int seed) {
  queue_junk(amount, working_config().depth, uint64_t(seed));
}

// =============================================================================
// Panel
// =============================================================================

namespace tb {
namespace {

struct Panel {
  int line_blank = 0;
  int frame_blank = 0;
  int gap = 0;
  bool ready = false;
  int blank = 0;

  bool in_frame = false;
  std::vector<uint32_t> pixels;
  int line_beats = 0;
  int width_beats = 0;
  int lines = 0;
  uint64_t first_cycle = 0;
  uint64_t frame_starved = 0;
  bool warned = false;
  uint64_t frames = 0;
  uint64_t beats = 0;
  std::vector<PanelFrame> log;

  // Clocks inside a frame with ready high and no beat, and the longest run
  uint64_t starved = 0;
  uint64_t starves = 0;
  uint64_t run = 0;
  uint64_t longest = 0;
  int longest_line = 0;
  int longest_beat = 0;

  // Gaps of the frame in progress and of the last complete frame
  std::vector<PanelGap> gaps;
  std::vector<PanelGap> last_gaps;
};

Panel& panel() {
  static Panel instance;
  return instance;
}

void unpack_beat(const svBitVecVal* data, uint32_t pixel[4]) {
  const uint32_t mask = (1u << 30) - 1;
  pixel[0] = data[0] & mask;
  pixel[1] = (data[0] >> 30 | data[1] << 2) & mask;
  pixel[2] = (data[1] >> 28 | data[2] << 4) & mask;
  pixel[3] = (data[2] >> 26 | data[3] << 6) & mask;
}

bool frame_complete(const Panel& p) {
  for (const auto& candidate : decode_candidates())
    if (candidate->cfg.frame_w == 4 * p.width_beats && candidate->cfg.frame_h == p.lines)
      return true;
  return false;
}

void accept_beat(Panel& p, const svBitVecVal* data, int user) {
  const bool sof = user & kSof;
  const bool eol = user & kEol;
  ++p.beats;
  if (sof) {
    if (p.in_frame && (p.lines > 0 || p.line_beats > 0))
      fail("panel: SOF at line %d beat %d of an unfinished %d-beat-wide frame", p.lines,
           p.line_beats, p.width_beats);
    p.in_frame = true;
    p.pixels.clear();
    p.line_beats = 0;
    p.width_beats = 0;
    p.lines = 0;
    p.first_cycle = cycle();
    p.frame_starved = 0;
    p.gaps.clear();
    p.warned = false;
  } else if (!p.in_frame) {
    if (!p.warned) fail("panel: beat without SOF outside a frame");
    p.warned = true;
    return;
  }
  count(kCheckStream);
  uint32_t pixel[4];
  unpack_beat(data, pixel);
  p.pixels.insert(p.pixels.end(), pixel, pixel + 4);
  ++p.line_beats;
  if (p.line_beats > 1920 / 4 && !p.warned) {
    fail("panel: line %d runs past 1920 pixels without EOL", p.lines);
    p.warned = true;
  }
  if (!eol) return;

  if (p.width_beats == 0) {
    p.width_beats = p.line_beats;
  } else if (p.line_beats != p.width_beats) {
    fail("panel: line %d holds %d beats, the first line %d", p.lines, p.line_beats, p.width_beats);
  }
  ++p.lines;
  p.line_beats = 0;
  p.blank = p.line_blank;
  if (frame_complete(p)) {
    Image frame;
    frame.width = 4 * p.width_beats;
    frame.height = p.lines;
    frame.pixels = p.pixels;
    check_output_frame(frame, p.first_cycle, cycle());
    p.log.push_back({p.first_cycle, cycle(), p.frame_starved});
    p.last_gaps = p.gaps;
    ++p.frames;
    p.in_frame = false;
    p.blank = p.frame_blank;
  } else if (p.lines > 2160) {
    fail("panel: frame of %d lines matches no expected frame", p.lines);
    p.in_frame = false;
  }
}

}  // namespace

const std::vector<PanelFrame>& panel_log() { return panel().log; }

void reset_panel() {
  Panel& p = panel();
  p.in_frame = false;
  p.pixels.clear();
  p.line_beats = p.width_beats = p.lines = 0;
  p.blank = 0;
}

}  // namespace tb

extern "C" void tb_panel_tick(svBit reset, svBit valid, const svBitVecVal* data, int user,
                              svBit* ready) {
  Panel& p = panel();
  if (!reset && !valid && p.ready && p.in_frame) {
    ++p.starved;
    ++p.frame_starved;
    if (p.run == 0) p.gaps.push_back({p.lines, p.line_beats, 0});
    ++p.gaps.back().clocks;
    if (p.run++ == 0) ++p.starves;
    if (p.run > p.longest) {
      p.longest = p.run;
      p.longest_line = p.lines;
      p.longest_beat = p.line_beats;
    }
  } else {
    p.run = 0;
  }
  if (!reset && valid && p.ready) accept_beat(p, data, user);
  if (p.blank > 0) {
    --p.blank;
    p.ready = false;
  } else {
    p.ready = !rng().percent(p.gap);
  }
  *ready = p.ready;
}

extern "C" void tb_panel_timing(int line_blank, int frame_blank, int gap) {
  Panel& p = panel();
  p.line_blank = line_blank;
  p.frame_blank = frame_blank;
  p.gap = gap;
}

// Prints where the decoder left the panel waiting inside frames, then
// starts afresh.
extern "C" void tb_panel_starve_report() {
  Panel& p = panel();
  note("output missing for %llu clocks in %llu gaps inside frames, the longest %llu clocks at "
       "line %d beat %d",
       static_cast<unsigned long long>(p.starved), static_cast<unsigned long long>(p.starves),
       static_cast<unsigned long long>(p.longest), p.longest_line, p.longest_beat);
  p.starved = p.starves = p.run = p.longest = 0;
}

// Notes every gap of the last complete frame, clocks with the panel ready and
// no beat, at the line and beat that came late. Returns the number of gaps.
extern "C" int tb_panel_gaps() {
  const Panel& p = panel();
  uint64_t clocks = 0;
  for (const PanelGap& gap : p.last_gaps) {
    note("output gap of %llu clocks at line %d beat %d",
         static_cast<unsigned long long>(gap.clocks), gap.line, gap.beat);
    clocks += gap.clocks;
  }
  note("last frame: %zu output gaps, %llu clocks", p.last_gaps.size(),
       static_cast<unsigned long long>(clocks));
  return int(p.last_gaps.size());
}

extern "C" int tb_panel_frames() { return int(panel().frames); }

extern "C" int tb_panel_busy() { return panel().in_frame ? 1 : 0; }
