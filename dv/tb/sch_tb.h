// =============================================================================
// sch_tb.h : shared state of the top-level testbench harness
// =============================================================================

#ifndef SCH_TB_H
#define SCH_TB_H

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "../model/sch_model.h"

namespace tb {

// -----------------------------------------------------------------------------
// Reporting
// -----------------------------------------------------------------------------

enum Check {
  kCheckMemory,
  kCheckPixel,
  kCheckFrame,
  kCheckEncRec,
  kCheckDecRec,
  kCheckBound,
  kCheckDecBound,
  kCheckAxi,
  kCheckStream,
  kCheckRegister,
  kCheckCount
};

extern const char* const kCheckNames[kCheckCount];

void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));
void note(const char* format, ...) __attribute__((format(printf, 1, 2)));
void count(Check check, uint64_t amount = 1);
uint64_t cycle();

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------

class Random {
 public:
  explicit Random(uint64_t seed = 1) { reseed(seed); }
  void reseed(uint64_t seed) { state_ = seed * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull; }
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  int below(int limit) { return limit > 0 ? int(next() % uint64_t(limit)) : 0; }
  bool percent(int chance) { return chance > 0 && below(100) < chance; }

 private:
  uint64_t state_;
};

Random& rng();
uint64_t hash(uint64_t value);

// -----------------------------------------------------------------------------
// Frame memory
// -----------------------------------------------------------------------------

// Pages are filled with a pattern derived from their address when first
// touched, so a byte the design never writes cannot match by accident.
class Memory {
 public:
  uint8_t read(uint32_t address);
  void write(uint32_t address, uint8_t value);
  std::vector<uint8_t> snapshot(uint32_t base, size_t size);
  void load(uint32_t base, const std::vector<uint8_t>& data);

 private:
  std::vector<uint8_t>& page(uint32_t address);
  std::unordered_map<uint32_t, std::vector<uint8_t>> pages_;
};

Memory& memory();

// -----------------------------------------------------------------------------
// Images
// -----------------------------------------------------------------------------

struct Image {
  int width = 0;
  int height = 0;
  int depth = 8;
  std::vector<uint32_t> pixels;  // R 9:0, G 19:10, B 29:20
  uint32_t& at(int x, int y) { return pixels[size_t(y) * width + x]; }
  uint32_t at(int x, int y) const { return pixels[size_t(y) * width + x]; }
};

Image blank_image(int width, int height, int depth);
Image make_image(const std::string& spec, int width, int height, int depth, uint64_t seed);
void set_image_folder(const std::string& folder);

uint32_t pack_rgb(int r, int g, int b);
uint32_t sample_mask(int depth);

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------

struct Build {
  bool has_10bit = true;
  bool has_bp = true;
};

Build& build();
SchConfig& working_config();  // as the test last programmed the registers
unsigned& mode_mask();         // encoder candidates of the design under test

// Codes an image with the model into frame memory at the format's base and
// returns the mask of the modes its blocks use, and the blocks if asked.
int load_coded(const SchConfig& cfg, const Image& image, std::vector<BlockInfo>* blocks = nullptr);

int window_width(const SchConfig& cfg);
int window_height(const SchConfig& cfg);
bool same_format(const SchConfig& a, const SchConfig& b);
std::string describe(const SchConfig& cfg);

// -----------------------------------------------------------------------------
// Scoreboards
// -----------------------------------------------------------------------------

// One encoded frame as the model predicts it
struct EncodeExpect {
  int id = 0;
  SchConfig cfg;
  Image source;                  // window-sized, after framing repair
  std::vector<uint8_t> image;    // model memory image from fm_base
  std::map<int64_t, BlockInfo> blocks;
  std::map<int64_t, bool> seen;
  size_t seen_count = 0;
};

// One acceptable decoded frame
struct DecodeExpect {
  int id = 0;
  int group = 0;  // candidates of one group share geometry and format
  SchConfig cfg;
  std::vector<uint32_t> rgb;
  std::map<int64_t, BlockInfo> blocks;
  bool overrun = false;
  bool bp_unsupported = false;
  std::shared_ptr<const EncodeExpect> source;  // encoded frame that memory holds, if any
};

int64_t block_key(int slice, int n);

void expect_encode(const std::shared_ptr<EncodeExpect>& frame);
void reset_scoreboards();
const std::vector<std::shared_ptr<DecodeExpect>>& decode_candidates();
void check_output_frame(const Image& frame, uint64_t first_cycle, uint64_t last_cycle);

// -----------------------------------------------------------------------------
// Stream models
// -----------------------------------------------------------------------------

// One complete output frame, with the clocks inside it that the panel was
// ready and no beat came
struct PanelFrame {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t starved = 0;
};

// Clocks in a row inside a frame that the panel was ready and no beat came,
// at the line and beat that came late
struct PanelGap {
  int line = 0;
  int beat = 0;
  uint64_t clocks = 0;
};

const std::vector<PanelFrame>& panel_log();

void reset_source();
void reset_panel();
void reset_axi();

}  // namespace tb

#endif
