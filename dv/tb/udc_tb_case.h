#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "udc_model.h"
#include "udc_tb_env.h"

namespace udc_tb {

struct Fault {
  enum Kind { None, ShortLine, LongLine, EarlyUser, ExtraLines };
  Kind kind = None;
  int line = 0;   // picture line of the fault
  int beats = 0;  // ShortLine: beats sent, LongLine: extra beats, EarlyUser: beat carrying tuser
  int count = 0;  // ExtraLines: lines after the picture
};

struct FrameSpec {
  std::string image;
  int cfg = 0;                 // configuration the stimulus is built for
  bool commit_before = false;  // commit cfg before the frame starts
  int source_gap = -1;         // idle cycles before each of its lines, -1 for the run's source
  Fault fault;
};

struct SourceSpec {
  enum Mode { Full, Gap, Random };
  Mode mode = Full;
  int gap = 0;        // Gap: idle cycles between lines
  double prob = 0.0;  // Random: chance of an idle run before a beat
  int max = 0;        // Random: longest idle run
  bool tdata_first = false;
};

struct Action {
  enum Kind { Commit, Reset, Write };
  Kind kind = Commit;
  int frame = 0;
  int line = 0;
  int cfg = 0;            // Commit: configuration to commit, Write: values written
  bool rejected = false;  // Commit: the model rejects the set, so the ready set stays
};

// BP on against BP off, per frame and over a run's frames
struct BpTargets {
  double gain = -1;   // dB every frame gains at least, negative for none
  bool above = false;  // every frame above its BP-off figure
  double share = 0;   // BP groups over the groups with a full search window, per frame, above this
  bool mean = false;  // mean with BP on at least the mean with BP off
  double loss = -1;   // dB no frame falls below its BP-off figure by more, negative for none
  bool any() const { return gain >= 0 || above || share > 0 || mean || loss >= 0; }
};

struct RunSpec {
  std::string label;
  std::vector<udc::Config> configs;
  std::vector<FrameSpec> frames;
  std::vector<Action> actions;
  SourceSpec source;
  SinkPattern sink;
  bool check_latency = false;
  bool check_start_hold = false;  // exact hold cycle of a start of frame after a larger D
  bool check_timeline = false;    // the case's runs share one D and one output timeline
  std::vector<udc::Mode> require_modes;  // modes the decoded groups must contain
  std::string hold_reference;     // run whose start of frame shows the end of the padding
  bool measure_stall = false;
  bool measure_timeline = false;
  bool measure_psnr = false;
  bool measure_first_groups = false;
  bool measure_joins = false;     // write-back of each core around every frame change
  bool check_qp_level = false;    // a uniform QP table must set the QP it names
  bool watch_underflow = false;   // UNDERFLOW may rise, and its first cycle is recorded
  double psnr_target = 0;  // dB, 0 when the run has no target
  BpTargets bp_targets;
  uint32_t irq_required = 0;
  uint32_t irq_allowed = 0;  // may be set beyond the defaults
  long expect_stall = -1;    // stall cycles the run must show
  long expect_stall_max = -1;  // stall cycles the run may show at most
  int expect_fullness = 0;   // percent of the headroom every flat-to-busy slice must reach
  int expect_join = 0;       // a core must write the next frame's first group this many cycles after the last
  int expect_qp_share = 0;   // percent of the table's groups that must sit at the QP level
  int commit_poll_gap = 0;
};

struct Validation {
  int intent = -1;  // status code the case means to provoke
  udc::Config cfg;
};

struct CaseSpec {
  std::string name;
  std::string procedure;  // a named register or reset procedure instead of streams
  std::map<std::string, std::string> args;
  std::vector<RunSpec> runs;
  std::vector<Validation> validations;
  unsigned seed = 1;
  bool require_bp = false;  // frames with BP on must code BP groups over the case
};

// Case file reader; the random generator needs the corpus names
CaseSpec read_case(const std::string& path, const std::vector<std::string>& corpus_names);

// Configuration keys shared by case files and procedures
void apply_config_key(udc::Config& cfg, const std::string& key, const std::string& value);

// Draws of a random run: 4:4:4 only, every format, 4:2:2 and 4:2:0 only, or
// 4:4:4 with BP on at the upper rates
enum class RandomDraw { Plain, Formats, Chroma, Bp };

// Random run of a seed. In the plain and formats draws ICH and BP go on
// together in every other 4:4:4 set of a case, from its first, and
// tools_next carries the turn from one run to the next.
RunSpec random_run(unsigned seed, const std::vector<std::string>& corpus_names, RandomDraw draw, bool& tools_next);

}  // namespace udc_tb
