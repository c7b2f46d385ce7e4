#pragma once

#include <array>
#include <climits>
#include <cstdint>
#include <string>
#include <vector>

#include "udc_tb_case.h"
#include "udc_tb_frames.h"

namespace udc_tb {

struct Settings {
  std::string out_dir;
  std::vector<std::string> plusargs;
  std::string ffmpeg = "ffmpeg";
  udc::ImplSupports impl;
};

struct PsnrFigure {
  std::string image;
  int bpc = 0;
  int bpp16 = 0;
  std::string format;  // sampling and colour space
  double target = 0;   // dB, 0 for none
  double psnr = 0;     // dB, infinity when lossless
  bool bp = false;     // BP enabled in 4:4:4
  long bp_groups = 0;  // BP groups in the decoded RTL bits
  long full_groups = 0;     // groups whose group n - 2 allows all 30 vectors
  long bp_full_groups = 0;  // BP groups among them
  long bp_gated = 0;        // model encoder: BP chosen, coded without it below QPbp
  double psnr_bp_off = 0;  // dB, the model's bits for the same set with BP off
  BpTargets targets;
  std::string run;
};

struct RunReport {
  std::string label;
  std::vector<std::string> failures;
  std::vector<std::string> notes;
  int frames_checked = 0;
  long groups_checked = 0;
  std::array<long, 4> modes{};  // decoded groups per udc::Mode
  int ich_frames = 0;           // coded frames whose set has ICH on
  int bp_frames = 0;            // coded frames whose set has BP on
  long cycles = 0;
  long stall_cycles = 0;
  long latency_groups = 0;
  long late_groups = 0;
  long min_slack = LONG_MAX;
  long max_latency = 0;
  std::vector<int> latency_d;  // D of every coded frame
  std::vector<long> start_accept;  // cycle each stimulus frame's first beat was taken, -1 never
  std::vector<long> start_offer;   // cycle it was first offered
  std::vector<int> frame_d;        // D of the set each stimulus frame was built for, -1 unknown
  long stall_start = -1;      // first cycle of the chosen link stall
  long underflow_cycle = -1;  // first cycle of a watched UNDERFLOW
  uint64_t timeline_hash = 0;
  long timeline_beats = 0;
  std::vector<PsnrFigure> psnr;
  int model_match = 0;
  int model_differ = 0;
  std::string model_first_diff;
  bool pass() const { return failures.empty(); }
  void fail(const std::string& msg);
  void note(const std::string& msg);
};

// A run of frames through the block and every check on its output
RunReport execute_run(const RunSpec& run, const Settings& settings, Corpus& corpus, unsigned seed);

// The named register, race and reset procedures
std::vector<RunReport> run_procedure(const CaseSpec& spec, const Settings& settings, Corpus& corpus);

// Helpers shared with the procedures
std::string hex(uint32_t value);
bool program_config(class Env& env, const udc::Config& cfg, const udc::ImplSupports& impl, RunReport& rep,
                    int* latency = nullptr);

}  // namespace udc_tb
