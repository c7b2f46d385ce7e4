#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <map>
#include <cstring>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "udc_tb_case.h"
#include "udc_tb_check.h"
#include "udc_tb_run.h"

namespace {

const char* const kUsage =
    "usage: udc_tb --case FILE --corpus LIST --frames DIR --out DIR [--seed N] [+plusargs]\n"
    "       udc_tb --selfcheck --corpus LIST --frames DIR\n";

std::string fixed(double value, int digits) {
  if (std::isinf(value)) return "inf";
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

std::string mode_counts(const std::array<long, 4>& modes) {
  std::ostringstream os;
  os << "ich " << modes[static_cast<size_t>(udc::Mode::Ich)] << " bp " << modes[static_cast<size_t>(udc::Mode::Bp)]
     << " map " << modes[static_cast<size_t>(udc::Mode::Map)] << " mid " << modes[static_cast<size_t>(udc::Mode::Mid)];
  return os.str();
}

// START HOLD AFTER A FRAMING ERROR
// The padding of a broken frame ends inside the block. The reference run codes
// the same broken frame and then a frame under a set of equal D, whose start
// of frame is taken in the cycle after the padding is in, so the padding's
// last cycle is one before that. A frame under a smaller D must be taken
// exactly D_prev - D cycles after it, as after a last input beat.
void check_hold_after_error(const std::vector<udc_tb::RunSpec>& runs, std::vector<udc_tb::RunReport>& reports) {
  for (size_t i = 0; i < runs.size() && i < reports.size(); ++i) {
    if (runs[i].hold_reference.empty()) continue;
    udc_tb::RunReport& rep = reports[i];
    const udc_tb::RunReport* ref = nullptr;
    for (const udc_tb::RunReport& r : reports)
      if (r.label == runs[i].hold_reference) ref = &r;
    if (!ref || ref->start_accept.size() < 2 || rep.start_accept.size() < 2 || ref->frame_d.size() < 2 ||
        rep.frame_d.size() < 2) {
      rep.fail("hold after a framing error: reference run " + runs[i].hold_reference + " has no two frames");
      continue;
    }
    const long ref_wait = ref->start_accept[1] - ref->start_accept[0];
    if (ref->frame_d[1] < ref->frame_d[0] || ref->start_offer[1] < 0 || ref->start_offer[1] >= ref->start_accept[1]) {
      rep.fail("hold after a framing error: the reference start of frame did not wait for the padding (D " +
               std::to_string(ref->frame_d[0]) + " -> " + std::to_string(ref->frame_d[1]) + ", offered at " +
               std::to_string(ref->start_offer[1]) + ", taken at " + std::to_string(ref->start_accept[1]) + ")");
      continue;
    }
    const long hold = rep.frame_d[0] - rep.frame_d[1];
    const long padding_end = rep.start_accept[0] + ref_wait - 1;
    const long expect = padding_end + std::max(1L, hold);
    std::ostringstream os;
    os << "hold after a framing error: D " << rep.frame_d[0] << " -> " << rep.frame_d[1] << ", padding in by cycle "
       << padding_end << " (reference " << runs[i].hold_reference << "), start of frame offered at "
       << rep.start_offer[1] << ", taken at " << rep.start_accept[1] << ", expected exactly " << expect;
    std::string verdict = "pass";
    if (hold <= 0 || rep.start_offer[1] < 0 || rep.start_offer[1] > expect)
      verdict = "the run does not test the hold";
    else if (rep.start_accept[1] != expect)
      verdict = "FAIL";
    if (verdict != "pass") rep.fail(os.str() + (verdict == "FAIL" ? "" : ": " + verdict));
    std::printf("run '%s': %s: %s\n", rep.label.c_str(), os.str().c_str(), verdict.c_str());
  }
}

// HARNESS SELF-CHECK
// The output checks run on the model encoder's own beats and reconstruction,
// clean and with one planted fault each, before any RTL result is trusted.
struct Planted {
  const char* what;
  int kind;  // 0 none, 1 stream bit, 2 reconstruction sample, 3 tkeep, 4 component mask
};

bool selfcheck(udc_tb::Corpus& corpus, const udc_tb::Settings& settings) {
  std::vector<udc::Config> configs(5);
  configs[0].pic_width = 1024;
  configs[0].pic_height = 32;
  configs[1].slice_width = 20;
  configs[1].pic_width = 20;
  configs[1].slice_height = 8;
  configs[1].pic_height = 16;
  configs[1].bpc = 8;
  configs[1].bpp16 = 131;
  configs[2] = configs[0];
  configs[2].ycbcr = true;
  configs[2].bpc = 12;
  configs[2].bpp16 = 112;
  configs[3] = configs[0];
  configs[3].ich_en = true;
  configs[3].bp_en = true;
  configs[4] = configs[0];
  configs[4].ycbcr = true;
  configs[4].chroma = udc::kChroma420;
  configs[4].pic_height = 27;
  configs[4].slice_height = 9;
  const Planted faults[] = {{"clean", 0},
                            {"flipped stream bit", 1},
                            {"wrong reconstruction", 2},
                            {"bad tkeep", 3},
                            {"wrong write-back mask", 4}};
  bool ok = true;
  for (const udc::Config& cfg : configs) {
    const udc::Picture pic = udc_tb::make_picture(corpus.image("testsrc2"), cfg.pic_width, cfg.pic_height, cfg.bpc);
    const udc::EncodeResult enc = udc::encode(cfg, pic, settings.impl);
    if (enc.status != udc::Status::Ok || enc.stream.empty()) {
      std::printf("selfcheck: %dx%d L %d is rejected by the model with code %d\n", cfg.pic_width, cfg.pic_height,
                  cfg.slice_width, static_cast<int>(enc.status));
      ok = false;
      continue;
    }
    for (const Planted& fault : faults) {
      std::vector<uint8_t> stream = enc.stream;
      if (fault.kind == 1) stream[stream.size() / 2] ^= 0x10;
      const std::vector<udc::Beat> model_beats = udc::to_beats(stream, enc.packets);
      std::vector<udc_tb::OutBeat> beats;
      long cycle = 100;
      for (const udc::Beat& b : model_beats) {
        udc_tb::OutBeat o;
        o.data = b.data;
        o.keep = b.keep;
        o.last = b.last;
        o.user = b.user;
        o.cycle = cycle++;
        beats.push_back(o);
      }
      if (fault.kind == 3) beats[beats.size() / 2].keep = 0x7f;
      std::array<std::vector<udc_tb::RecGroup>, udc_tb::kCores> rec;
      std::array<std::vector<udc_tb::CodedRec>, udc_tb::kCores> coded;
      for (const udc::SliceResult& slice : enc.slices) {
        for (const udc::GroupTrace& tr : slice.groups) {
          udc_tb::RecGroup g;
          g.frame_first = slice.row == 0 && tr.tag.n == 0;
          g.frame_last = slice.row == cfg.pic_height / cfg.slice_height - 1 && tr.tag.slice_last;
          g.slice_first = tr.tag.slice_first;
          g.slice_last = tr.tag.slice_last;
          g.line_first = tr.tag.line_first;
          g.line_last = tr.tag.line_last;
          g.first_line = tr.tag.first_line;
          g.group = tr.tag.group;
          g.line = tr.tag.line;
          g.last_pix = tr.tag.last_pix;
          for (int j = 0; j < 3; ++j)
            for (int c = 0; c < 3; ++c) g.pix[static_cast<size_t>(j)][static_cast<size_t>(c)] = tr.rec[c][j];
          g.comp = 0;
          for (int c = 0; c < 3; ++c)
            if (tr.present[static_cast<size_t>(c)]) g.comp |= 1 << c;
          rec[static_cast<size_t>(slice.col)].push_back(g);
        }
      }
      // the reconstruction fault goes into the last component the group codes
      udc_tb::RecGroup& victim = rec[0][rec[0].size() / 3];
      const size_t comp = (victim.comp & 4) ? 2 : (victim.comp & 2) ? 1 : 0;
      if (fault.kind == 2) victim.pix[1][comp] ^= 1;
      if (fault.kind == 4) victim.comp ^= 2;
      udc_tb::ExpectedFrame e;
      e.image = "testsrc2";
      e.cfg = cfg;
      e.picture = pic;
      udc_tb::CheckOptions opt;
      opt.impl = settings.impl;
      udc_tb::RunReport rep;
      udc_tb::check_output({e}, beats, rec, coded, opt, rep);
      const bool clean = rep.pass() && rep.model_differ == 0;
      const bool expect_clean = fault.kind == 0;
      if (clean != expect_clean) {
        ok = false;
        std::printf("selfcheck: %dx%d L %d %s: checks %s\n", cfg.pic_width, cfg.pic_height, cfg.slice_width,
                    fault.what, clean ? "missed the fault" : "failed a clean frame");
        for (const std::string& f : rep.failures) std::printf("  fail: %s\n", f.c_str());
      }
    }
  }
  std::printf("SELFCHECK %s\n", ok ? "PASS" : "FAIL");
  return ok;
}

// BP on against BP off: the targets a run's frames miss
std::vector<std::string> bp_target_misses(const std::vector<udc_tb::PsnrFigure>& psnr) {
  std::vector<std::string> missed;
  struct Sums {
    double on = 0;
    double off = 0;
    int frames = 0;
    bool mean = false;
    bool covered = true;  // every frame has a finite figure with BP on and off
  };
  std::map<std::string, Sums> runs;
  for (const udc_tb::PsnrFigure& p : psnr) {
    const std::string frame = "[" + p.run + "] " + p.image;
    if (!p.bp) {
      if (p.targets.any()) missed.push_back(frame + ": a BP target on a frame without BP");
      continue;
    }
    const double gain = p.psnr - p.psnr_bp_off;
    if (p.targets.gain >= 0 && !(gain >= p.targets.gain))
      missed.push_back(frame + ": BP on " + fixed(gain, 2) + " dB against BP off, target at least " +
                       fixed(p.targets.gain, 2));
    if (p.targets.above && !(p.psnr > p.psnr_bp_off)) missed.push_back(frame + ": BP on not above BP off");
    if (p.targets.share > 0 && !(p.bp_full_groups > p.targets.share * static_cast<double>(p.full_groups)))
      missed.push_back(frame + ": " + std::to_string(p.bp_full_groups) + " BP groups of " +
                       std::to_string(p.full_groups) + " with a full search window, target above " +
                       fixed(100 * p.targets.share, 0) + "%");
    if (p.targets.loss >= 0 && !(gain >= -p.targets.loss))
      missed.push_back(frame + ": BP on " + fixed(-gain, 2) + " dB below BP off, limit " + fixed(p.targets.loss, 2));
    Sums& sums = runs[p.run];
    sums.mean = sums.mean || p.targets.mean;
    if (std::isinf(p.psnr) || std::isinf(p.psnr_bp_off)) {
      sums.covered = sums.covered && std::isinf(p.psnr) && std::isinf(p.psnr_bp_off);
      continue;
    }
    sums.on += p.psnr;
    sums.off += p.psnr_bp_off;
    ++sums.frames;
  }
  for (const auto& kv : runs) {
    const Sums& sums = kv.second;
    if (!sums.mean) continue;
    const double on = sums.frames ? sums.on / sums.frames : 0;
    const double off = sums.frames ? sums.off / sums.frames : 0;
    if (!sums.covered || on < off)
      missed.push_back("[" + kv.first + "] mean with BP on " + fixed(on, 3) + " dB, BP off " + fixed(off, 3) + " dB" +
                       (sums.covered ? "" : ", one figure lossless and the other not"));
  }
  return missed;
}

// Mean PSNR of each run with a target, over its frames that are not lossless
std::vector<std::string> psnr_target_misses(const std::vector<udc_tb::PsnrFigure>& psnr) {
  struct Sums {
    double sum = 0;
    int finite = 0;
    int frames = 0;
    double target = 0;
  };
  std::map<std::string, Sums> runs;
  for (const udc_tb::PsnrFigure& p : psnr) {
    if (p.target <= 0) continue;
    Sums& sums = runs[p.run];
    sums.target = std::max(sums.target, p.target);
    ++sums.frames;
    if (std::isinf(p.psnr)) continue;
    sums.sum += p.psnr;
    ++sums.finite;
  }
  std::vector<std::string> missed;
  for (const auto& kv : runs) {
    const Sums& sums = kv.second;
    if (sums.finite == 0) continue;
    const double mean = sums.sum / sums.finite;
    if (!(mean >= sums.target))
      missed.push_back("[" + kv.first + "] mean " + fixed(mean, 2) + " dB over " + std::to_string(sums.finite) +
                       " finite of " + std::to_string(sums.frames) + " frames, target at least " +
                       fixed(sums.target, 2));
  }
  return missed;
}

}  // namespace

int main(int argc, char** argv) {
  std::string case_path;
  std::string corpus_path;
  std::string frame_dir;
  udc_tb::Settings settings;
  unsigned seed = 1;
  bool self = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "%s", kUsage);
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--case") case_path = value();
    else if (arg == "--corpus") corpus_path = value();
    else if (arg == "--frames") frame_dir = value();
    else if (arg == "--out") settings.out_dir = value();
    else if (arg == "--seed") seed = static_cast<unsigned>(std::stoul(value()));
    else if (arg == "--ffmpeg") settings.ffmpeg = value();
    else if (arg == "--selfcheck") self = true;
    else if (!arg.empty() && arg[0] == '+') settings.plusargs.push_back(arg);
    else {
      std::fprintf(stderr, "%s", kUsage);
      return 2;
    }
  }
  if (self && !corpus_path.empty() && !frame_dir.empty()) {
    try {
      udc_tb::Corpus corpus(corpus_path, frame_dir);
      return selfcheck(corpus, settings) ? 0 : 1;
    } catch (const std::exception& err) {
      std::printf("SELFCHECK FAIL: %s\n", err.what());
      return 1;
    }
  }
  if (case_path.empty() || corpus_path.empty() || frame_dir.empty() || settings.out_dir.empty()) {
    std::fprintf(stderr, "%s", kUsage);
    return 2;
  }

  std::string name = case_path.substr(case_path.find_last_of('/') + 1);
  name = name.substr(0, name.find('.'));
  std::vector<udc_tb::RunReport> reports;
  udc_tb::CaseSpec spec;
  try {
    udc_tb::Corpus corpus(corpus_path, frame_dir);
    spec = udc_tb::read_case(case_path, corpus.names());
    if (!spec.procedure.empty()) {
      reports = udc_tb::run_procedure(spec, settings, corpus);
    } else {
      unsigned run_seed = seed * 1000003u + spec.seed;
      for (const udc_tb::RunSpec& run : spec.runs) {
        reports.push_back(udc_tb::execute_run(run, settings, corpus, run_seed++));
        const udc_tb::RunReport& r = reports.back();
        std::string tools;
        if (r.ich_frames > 0 || r.bp_frames > 0)
          tools = ", ICH on in " + std::to_string(r.ich_frames) + " and BP on in " + std::to_string(r.bp_frames);
        std::printf("run '%s': %s, %d frames%s, %ld groups (%s), %ld cycles\n", r.label.c_str(),
                    r.pass() ? "pass" : "FAIL", r.frames_checked, tools.c_str(), r.groups_checked,
                    mode_counts(r.modes).c_str(), r.cycles);
        for (const std::string& f : r.failures) std::printf("  fail: %s\n", f.c_str());
        for (const std::string& n : r.notes) std::printf("  note: %s\n", n.c_str());
        std::fflush(stdout);
      }
      check_hold_after_error(spec.runs, reports);
    }
  } catch (const std::exception& err) {
    udc_tb::RunReport r;
    r.fail(std::string("harness error: ") + err.what());
    reports.push_back(r);
    std::printf("  fail: %s\n", err.what());
  }

  // SUMMARY
  bool pass = !reports.empty();
  int frames = 0;
  long groups = 0;
  long late = 0;
  long latency_groups = 0;
  long min_slack = LONG_MAX;
  long max_latency = 0;
  long stall = 0;
  int match = 0;
  int differ = 0;
  std::string first_diff;
  std::set<uint64_t> timelines;
  std::set<int> dvalues;
  std::set<std::vector<int>> dsequences;  // D of each run's frames in order
  std::array<long, 4> modes{};
  int ich_frames = 0;
  int bp_frames = 0;
  std::vector<udc_tb::PsnrFigure> psnr;
  for (const udc_tb::RunReport& r : reports) {
    pass = pass && r.pass();
    frames += r.frames_checked;
    groups += r.groups_checked;
    late += r.late_groups;
    latency_groups += r.latency_groups;
    min_slack = std::min(min_slack, r.min_slack);
    max_latency = std::max(max_latency, r.max_latency);
    stall += r.stall_cycles;
    match += r.model_match;
    differ += r.model_differ;
    if (first_diff.empty()) first_diff = r.model_first_diff;
    timelines.insert(r.timeline_hash);
    for (int d : r.latency_d) dvalues.insert(d);
    dsequences.insert(r.latency_d);
    for (size_t m = 0; m < modes.size(); ++m) modes[m] += r.modes[m];
    ich_frames += r.ich_frames;
    bp_frames += r.bp_frames;
    psnr.insert(psnr.end(), r.psnr.begin(), r.psnr.end());
  }
  bool check_timeline = false;
  for (const udc_tb::RunSpec& run : spec.runs) check_timeline = check_timeline || run.check_timeline;
  std::string timeline_failure;
  if (check_timeline && (timelines.size() != 1 || dsequences.size() != 1)) {
    timeline_failure = std::to_string(timelines.size()) + " distinct output timelines and " +
                       std::to_string(dsequences.size()) + " distinct D sequences over " +
                       std::to_string(reports.size()) + " runs, expected one of each";
    pass = false;
  }

  // BP coverage of the case, from the model's decode of the block's bits
  const long bp_groups = modes[static_cast<size_t>(udc::Mode::Bp)];
  const long ich_groups = modes[static_cast<size_t>(udc::Mode::Ich)];
  std::string tools_failure;
  if (spec.require_bp && bp_frames > 0 && bp_groups == 0) {
    tools_failure = std::to_string(bp_frames) + " coded frames with BP on and no BP group decoded over the case";
    pass = false;
  }
  const std::vector<std::string> missed = bp_target_misses(psnr);
  const std::vector<std::string> psnr_missed = psnr_target_misses(psnr);
  const bool pass_before_targets = pass;
  if (!missed.empty() || !psnr_missed.empty()) pass = false;

  std::ostringstream line;
  line << "RESULT " << name << " " << (pass ? "PASS" : "FAIL");
  if (spec.procedure.empty()) {
    line << " frames=" << frames << " groups=" << groups << " model=" << match << "/" << (match + differ);
    line << " ich=" << modes[static_cast<size_t>(udc::Mode::Ich)] << " bp=" << modes[static_cast<size_t>(udc::Mode::Bp)]
         << " map=" << modes[static_cast<size_t>(udc::Mode::Map)] << " mid=" << modes[static_cast<size_t>(udc::Mode::Mid)];
    if (latency_groups) line << " late=" << late << "/" << latency_groups << " slack=" << min_slack;
    line << " stall=" << stall;
  } else {
    line << " steps=" << reports.size();
  }
  if (!timeline_failure.empty()) {
    line << " first: " << timeline_failure;
  } else if (pass_before_targets && !psnr_missed.empty()) {
    line << " first: PSNR target missed, " << psnr_missed.front();
  } else if (pass_before_targets && !missed.empty()) {
    line << " first: BP target missed, " << missed.front();
  } else if (!pass) {
    bool named = false;
    for (const udc_tb::RunReport& r : reports)
      if (!r.failures.empty()) {
        line << " first: [" << r.label << "] " << r.failures.front();
        named = true;
        break;
      }
    if (!named && !tools_failure.empty()) line << " first: " << tools_failure;
  }
  std::printf("%s\n", line.str().c_str());
  if (!first_diff.empty()) std::printf("MODEL %s first mismatch: %s\n", name.c_str(), first_diff.c_str());

  // MEASUREMENTS
  bool want_stall = false;
  bool want_timeline = false;
  for (const udc_tb::RunSpec& run : spec.runs) {
    want_stall = want_stall || run.measure_stall;
    want_timeline = want_timeline || run.measure_timeline;
  }
  if (want_stall) std::printf("MEASURE %s input stall cycles %ld\n", name.c_str(), stall);
  if (spec.require_bp)
    std::printf("MEASURE %s tools: %d coded 4:4:4 frames with ICH on, %d with BP on; %ld ICH groups, %ld BP groups "
                "decoded from the block's bits%s\n",
                name.c_str(), ich_frames, bp_frames, ich_groups, bp_groups,
                tools_failure.empty() ? "" : " (FAIL: no BP group)");
  std::ostringstream ds;
  for (int d : dvalues) ds << " " << d;
  if (latency_groups)
    std::printf("MEASURE %s groups on time %ld of %ld, least slack %ld cycles, longest group latency %ld cycles, D%s\n",
                name.c_str(), latency_groups - late, latency_groups, min_slack, max_latency, ds.str().c_str());
  if (want_timeline || check_timeline) {
    std::printf("MEASURE %s timeline over %zu runs: %zu distinct output timelines, %zu distinct D sequences (target 1 and 1)\n",
                name.c_str(), reports.size(), timelines.size(), dsequences.size());
    for (const udc_tb::RunSpec& run : spec.runs) {
      if (run.configs.empty()) continue;
      const int dmax = 2 * run.configs[0].slice_width + 128;
      for (int d : dvalues)
        std::printf("MEASURE %s D = %d against 2 x slice_width + 128 = %d: %s\n", name.c_str(), d, dmax,
                    d <= dmax ? "within" : "EXCEEDS");
      break;
    }
  }
  // PSNR means per format and depth, with the target where the run gives one
  struct Mean {
    double sum = 0;
    int finite = 0;
    int frames = 0;
    double target = 0;
    double off_sum = 0;
    int off_finite = 0;
    int bp_frames = 0;
  };
  std::map<std::string, Mean> means;
  for (const udc_tb::PsnrFigure& p : psnr) {
    const bool below = p.target > 0 && p.psnr < p.target;
    std::string bp_text;
    if (p.bp) {
      bp_text = ", BP off " + fixed(p.psnr_bp_off, 2) + " dB (model bits), " + std::to_string(p.bp_groups) +
                " BP groups, " + std::to_string(p.bp_full_groups) + " of " + std::to_string(p.full_groups) +
                " with a full search window, " + std::to_string(p.bp_gated) + " chosen below QPbp (model)";
    }
    std::printf("MEASURE %s psnr %s %s %d-bit %s bpp: %s dB%s%s\n", name.c_str(), p.image.c_str(), p.format.c_str(),
                p.bpc, fixed(p.bpp16 / 16.0, 2).c_str(), fixed(p.psnr, 2).c_str(),
                below ? (" (below " + fixed(p.target, 0) + ")").c_str() : "", bp_text.c_str());

    Mean& m = means[p.format + " " + std::to_string(p.bpc) + "-bit " + fixed(p.bpp16 / 16.0, 2) + " bpp"];
    ++m.frames;
    m.target = std::max(m.target, p.target);
    if (!std::isinf(p.psnr)) {
      m.sum += p.psnr;
      ++m.finite;
    }
    if (p.bp) {
      ++m.bp_frames;
      if (!std::isinf(p.psnr_bp_off)) {
        m.off_sum += p.psnr_bp_off;
        ++m.off_finite;
      }
    }
  }
  for (const auto& kv : means) {
    const Mean& m = kv.second;
    std::printf("MEASURE %s psnr mean %s over %d finite of %d frames: %s dB (%s)\n", name.c_str(), kv.first.c_str(),
                m.finite, m.frames, m.finite ? fixed(m.sum / m.finite, 2).c_str() : "inf",
                m.target > 0 ? ("target " + fixed(m.target, 0)).c_str() : "no target");
    if (m.bp_frames == m.frames)
      std::printf("MEASURE %s psnr mean %s with BP off (model bits) over %d finite of %d frames: %s dB\n",
                  name.c_str(), kv.first.c_str(), m.off_finite, m.frames,
                  m.off_finite ? fixed(m.off_sum / m.off_finite, 2).c_str() : "inf");
  }
  for (const std::string& text : psnr_missed)
    std::printf("MEASURE %s PSNR target missed: %s\n", name.c_str(), text.c_str());
  for (const std::string& text : missed) std::printf("MEASURE %s BP target missed: %s\n", name.c_str(), text.c_str());
  return pass ? 0 : 1;
}
