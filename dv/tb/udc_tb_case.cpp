#include "udc_tb_case.h"

#include <algorithm>
#include <fstream>
#include <random>
#include <sstream>
#include <stdexcept>

namespace udc_tb {

namespace {

std::vector<std::string> split(const std::string& text, char sep) {
  std::vector<std::string> out;
  std::stringstream ss(text);
  std::string item;
  while (std::getline(ss, item, sep))
    if (!item.empty()) out.push_back(item);
  return out;
}

int to_int(const std::string& text) { return std::stoi(text, nullptr, 0); }

// Keys keep their order because m scales the slice width given before it
struct KeyValues : std::vector<std::pair<std::string, std::string>> {
  size_t count(const std::string& key) const {
    return std::any_of(begin(), end(), [&](const value_type& kv) { return kv.first == key; }) ? 1 : 0;
  }
  std::string& operator[](const std::string& key) {
    for (value_type& kv : *this)
      if (kv.first == key) return kv.second;
    push_back({key, ""});
    return back().second;
  }
  const std::string& at(const std::string& key) const {
    for (const value_type& kv : *this)
      if (kv.first == key) return kv.second;
    throw std::runtime_error("missing key " + key);
  }
  void erase(const std::string& key) {
    std::vector<value_type>::erase(
        std::remove_if(begin(), end(), [&](const value_type& kv) { return kv.first == key; }), end());
  }
};

KeyValues key_values(const std::vector<std::string>& words, size_t from, std::vector<std::string>* bare = nullptr) {
  KeyValues kv;
  for (size_t i = from; i < words.size(); ++i) {
    const size_t eq = words[i].find('=');
    if (eq == std::string::npos) {
      if (bare) bare->push_back(words[i]);
      continue;
    }
    kv.push_back({words[i].substr(0, eq), words[i].substr(eq + 1)});
  }
  return kv;
}

uint32_t irq_bits(const std::string& list) {
  uint32_t bits = 0;
  for (const std::string& name : split(list, ',')) {
    if (name == "FRAMING") bits |= kIrqFraming;
    else if (name == "UNDERFLOW") bits |= kIrqUnderflow;
    else if (name == "OVERFLOW") bits |= kIrqOverflow;
    else if (name == "CFG_ERROR") bits |= kIrqCfgError;
    else if (name == "FRAME_DONE") bits |= kIrqFrameDone;
    else if (name == "CFG_DONE") bits |= kIrqCfgDone;
    else throw std::runtime_error("unknown interrupt bit " + name);
  }
  return bits;
}

void apply_table(udc::Config& cfg, const std::string& table) {
  const int qp_max = 2 * (cfg.bpc - 1);
  int value = 0;
  if (table == "low") value = 0;
  else if (table == "mid") value = qp_max / 2;
  else if (table == "high") value = qp_max;
  else throw std::runtime_error("unknown table level " + table);
  cfg.qp_table.fill(value);
}

std::vector<udc::Mode> mode_list(const std::string& list) {
  std::vector<udc::Mode> modes;
  for (const std::string& name : split(list, ',')) {
    if (name == "map") modes.push_back(udc::Mode::Map);
    else if (name == "bp") modes.push_back(udc::Mode::Bp);
    else if (name == "mid") modes.push_back(udc::Mode::Mid);
    else if (name == "ich") modes.push_back(udc::Mode::Ich);
    else throw std::runtime_error("unknown mode " + name);
  }
  return modes;
}

struct Parser {
  CaseSpec spec;
  udc::Config current;
  bool pending_commit = true;
  bool have_template = false;
  int last_cfg = -1;  // set the next frame without a commit is built for
  RunSpec point_template;
  const std::vector<std::string>& corpus;

  explicit Parser(const std::vector<std::string>& names) : corpus(names) {}

  RunSpec& run() {
    if (spec.runs.empty()) start_run("");
    return spec.runs.back();
  }

  void start_run(const std::string& label) {
    RunSpec r;
    r.label = label;
    spec.runs.push_back(r);
    pending_commit = true;
    last_cfg = -1;
  }

  int push_config(RunSpec& r) {
    r.configs.push_back(current);
    last_cfg = static_cast<int>(r.configs.size()) - 1;
    return last_cfg;
  }

  void add_frame(const std::string& image, const Fault& fault) {
    RunSpec& r = run();
    FrameSpec f;
    f.image = image;
    f.fault = fault;
    if (pending_commit || last_cfg < 0) {
      f.cfg = push_config(r);
      f.commit_before = true;
      pending_commit = false;
    } else {
      f.cfg = last_cfg;
    }
    r.frames.push_back(f);
  }

  void line(const std::vector<std::string>& w) {
    const std::string& cmd = w[0];
    if (cmd == "run") {
      start_run(w.size() > 1 ? w[1] : "");
      current = udc::Config{};
      have_template = false;
    } else if (cmd == "config") {
      for (const auto& kv : key_values(w, 1)) apply_config_key(current, kv.first, kv.second);
      pending_commit = true;
    } else if (cmd == "frame" || cmd == "frames") {
      std::vector<std::string> bare;
      auto kv = key_values(w, 1, &bare);
      Fault fault;
      if (kv.count("fault")) {
        const std::string& k = kv["fault"];
        if (k == "short_line") fault.kind = Fault::ShortLine;
        else if (k == "long_line") fault.kind = Fault::LongLine;
        else if (k == "early_tuser") fault.kind = Fault::EarlyUser;
        else if (k == "extra_lines") fault.kind = Fault::ExtraLines;
        else throw std::runtime_error("unknown fault " + k);
        fault.line = kv.count("line") ? to_int(kv["line"]) : 0;
        fault.beats = kv.count("beats") ? to_int(kv["beats"]) : 0;
        fault.count = kv.count("count") ? to_int(kv["count"]) : 1;
      }
      const std::string images = kv.count("image") ? kv["image"] : kv["images"];
      for (const std::string& image : split(images, ',')) {
        add_frame(image, fault);
        if (kv.count("source_gap")) run().frames.back().source_gap = to_int(kv["source_gap"]);
      }
    } else if (cmd == "source") {
      SourceSpec& s = run().source;
      std::vector<std::string> bare;
      auto kv = key_values(w, 1, &bare);
      for (const std::string& b : bare) {
        if (b == "full") s.mode = SourceSpec::Full;
        else if (b == "random") s.mode = SourceSpec::Random;
        else throw std::runtime_error("unknown source mode " + b);
      }
      if (kv.count("gap")) {
        s.mode = SourceSpec::Gap;
        s.gap = to_int(kv["gap"]);
      }
      if (kv.count("prob")) s.prob = std::stod(kv["prob"]);
      if (kv.count("max")) s.max = to_int(kv["max"]);
    } else if (cmd == "sink") {
      SinkPattern& s = run().sink;
      std::vector<std::string> bare;
      auto kv = key_values(w, 1, &bare);
      for (const std::string& b : bare) {
        if (b == "always") s.mode = SinkPattern::Always;
        else if (b == "random") s.mode = SinkPattern::Random;
        else if (b == "line_end") s.mode = SinkPattern::LineEnd;
        else if (b == "long") s.mode = SinkPattern::Long;
        else if (b == "periodic") s.mode = SinkPattern::Periodic;
        else throw std::runtime_error("unknown sink mode " + b);
      }
      if (kv.count("prob")) s.prob = std::stod(kv["prob"]);
      if (kv.count("stall")) s.stall = to_int(kv["stall"]);
      if (kv.count("every")) s.every = to_int(kv["every"]);
      if (kv.count("packets"))
        for (const std::string& p : split(kv["packets"], ':')) s.packets.push_back(to_int(p));
    } else if (cmd == "action") {
      RunSpec& r = run();
      std::vector<std::string> bare;
      auto kv = key_values(w, 1, &bare);
      Action a;
      a.frame = to_int(kv.at("frame"));
      a.line = to_int(kv.at("line"));
      kv.erase("frame");
      kv.erase("line");
      const auto has = [&](const char* word) { return std::find(bare.begin(), bare.end(), word) != bare.end(); };
      if (has("reset")) {
        a.kind = Action::Reset;
        pending_commit = true;
      } else if (has("write") || has("rejected")) {
        // registers written, or a rejected set committed, without changing
        // the set the case goes on with
        a.kind = has("write") ? Action::Write : Action::Commit;
        a.rejected = !has("write");
        udc::Config values = current;
        for (const auto& item : kv) apply_config_key(values, item.first, item.second);
        r.configs.push_back(values);
        a.cfg = static_cast<int>(r.configs.size()) - 1;
      } else {
        a.kind = Action::Commit;
        for (const auto& item : kv) apply_config_key(current, item.first, item.second);
        a.cfg = push_config(r);
        pending_commit = false;
      }
      r.actions.push_back(a);
    } else if (cmd == "check") {
      for (size_t i = 1; i < w.size(); ++i) {
        if (w[i] == "latency") run().check_latency = true;
        else if (w[i] == "start_hold") run().check_start_hold = true;
        else if (w[i] == "timeline") run().check_timeline = true;
        else if (w[i] == "qp_level") run().check_qp_level = true;
        else if (w[i].rfind("hold_reference=", 0) == 0) run().hold_reference = w[i].substr(15);
        else throw std::runtime_error("unknown check " + w[i]);
      }
    } else if (cmd == "measure") {
      for (size_t i = 1; i < w.size(); ++i) {
        if (w[i] == "stall") run().measure_stall = true;
        else if (w[i] == "timeline") run().measure_timeline = true;
        else if (w[i] == "psnr") run().measure_psnr = true;
        else if (w[i] == "first_groups") run().measure_first_groups = true;
        else if (w[i] == "joins") run().measure_joins = true;
        else if (w[i].rfind("target=", 0) == 0) run().psnr_target = std::stod(w[i].substr(7));
        else if (w[i].rfind("bp_gain=", 0) == 0) run().bp_targets.gain = std::stod(w[i].substr(8));
        else if (w[i] == "bp_above") run().bp_targets.above = true;
        else if (w[i].rfind("bp_share=", 0) == 0) run().bp_targets.share = std::stod(w[i].substr(9));
        else if (w[i] == "bp_mean") run().bp_targets.mean = true;
        else if (w[i].rfind("bp_loss=", 0) == 0) run().bp_targets.loss = std::stod(w[i].substr(8));
        else throw std::runtime_error("unknown measurement " + w[i]);
      }
    } else if (cmd == "expect") {
      auto kv = key_values(w, 1);
      if (kv.count("irq")) run().irq_required |= irq_bits(kv["irq"]);
      if (kv.count("allow")) run().irq_allowed |= irq_bits(kv["allow"]);
      if (kv.count("stall")) run().expect_stall = to_int(kv["stall"]);
      if (kv.count("stall_max")) run().expect_stall_max = to_int(kv["stall_max"]);
      if (kv.count("fullness")) run().expect_fullness = to_int(kv["fullness"]);
      if (kv.count("qp_share")) run().expect_qp_share = to_int(kv["qp_share"]);
      if (kv.count("join")) {
        run().expect_join = to_int(kv["join"]);
        run().measure_joins = true;
      }
      if (kv.count("modes")) run().require_modes = mode_list(kv["modes"]);
    } else if (cmd == "sweep") {
      sweep(key_values(w, 1));
    } else if (cmd == "point") {
      point(w.at(1), key_values(w, 2));
    } else if (cmd == "procedure") {
      spec.procedure = w.at(1);
      for (const auto& kv : key_values(w, 2)) spec.args[kv.first] = kv.second;
    } else if (cmd == "validate") {
      Validation v;
      v.cfg = current;
      for (const auto& kv : key_values(w, 1)) {
        if (kv.first == "intent") v.intent = to_int(kv.second);
        else apply_config_key(v.cfg, kv.first, kv.second);
      }
      spec.validations.push_back(v);
    } else if (cmd == "seed") {
      spec.seed = static_cast<unsigned>(to_int(w.at(1)));
    } else if (cmd == "random") {
      const int count = w.size() > 1 ? to_int(w[1]) : 1;
      RandomDraw draw = RandomDraw::Plain;
      if (w.size() > 2) {
        if (w[2] == "formats") draw = RandomDraw::Formats;
        else if (w[2] == "chroma") draw = RandomDraw::Chroma;
        else if (w[2] == "bp") draw = RandomDraw::Bp;
        else throw std::runtime_error("unknown random option " + w[2]);
      }
      bool tools_next = true;
      for (int i = 0; i < count; ++i)
        spec.runs.push_back(random_run(spec.seed * 7919u + i, corpus, draw, tools_next));
      spec.require_bp = true;
    } else {
      throw std::runtime_error("unknown case command " + cmd);
    }
  }

  // One single-frame run of the template (the run before the first point)
  // with its own image, configuration keys and required modes
  void point(const std::string& label, KeyValues kv) {
    if (!have_template) {
      point_template = run();
      spec.runs.pop_back();
      have_template = true;
    }
    RunSpec r = point_template;
    r.label = label;
    r.frames.clear();
    udc::Config cfg = current;
    for (const auto& item : kv) {
      if (item.first == "image") continue;
      if (item.first == "modes") r.require_modes = mode_list(item.second);
      else apply_config_key(cfg, item.first, item.second);
    }
    r.configs.assign(1, cfg);
    FrameSpec f;
    f.image = kv.at("image");
    f.cfg = 0;
    f.commit_before = true;
    r.frames.push_back(f);
    spec.runs.push_back(r);
  }

  // One run per image and table level, each a single frame of the current run
  void sweep(KeyValues kv) {
    const RunSpec base = run();
    spec.runs.pop_back();
    for (const std::string& image : split(kv["images"], ',')) {
      for (const std::string& table : split(kv["tables"], ',')) {
        RunSpec r = base;
        r.label = image + "/" + table;
        r.frames.clear();
        r.configs.assign(1, current);
        apply_table(r.configs[0], table);
        FrameSpec f;
        f.image = image;
        f.cfg = 0;
        f.commit_before = true;
        r.frames.push_back(f);
        spec.runs.push_back(r);
      }
    }
  }
};

}  // namespace

// CONFIGURATION KEYS
void apply_config_key(udc::Config& c, const std::string& key, const std::string& val) {
  auto list = [&](size_t n) {
    std::vector<int> v;
    for (const std::string& item : split(val, ':')) v.push_back(to_int(item));
    if (v.size() == 1) v.assign(n, v[0]);
    if (v.size() != n) throw std::runtime_error("list " + key + " needs " + std::to_string(n) + " values");
    return v;
  };
  if (key == "pic_width") c.pic_width = to_int(val);
  else if (key == "pic_height") c.pic_height = to_int(val);
  else if (key == "slice_width") c.slice_width = to_int(val);
  else if (key == "slice_height") c.slice_height = to_int(val);
  else if (key == "m") c.pic_width = to_int(val) * c.slice_width;
  else if (key == "bpc") c.bpc = to_int(val);
  else if (key == "chroma") c.chroma = val == "444" ? 0 : val == "422" ? 1 : val == "420" ? 2 : to_int(val);
  else if (key == "ycbcr") c.ycbcr = to_int(val) != 0;
  else if (key == "bpp16") c.bpp16 = to_int(val);
  else if (key == "bpp") c.bpp16 = static_cast<int>(std::stod(val) * 16 + 0.5);
  else if (key == "gap") c.gap = to_int(val);
  else if (key == "enable") c.enable = to_int(val) != 0;
  else if (key == "ich") c.ich_en = to_int(val) != 0;
  else if (key == "bp") c.bp_en = to_int(val) != 0;
  else if (key == "flat_qp") c.flat_qp = to_int(val);
  else if (key == "first_line_offset") c.first_line_offset = to_int(val);
  else if (key == "flat_threshold") c.flat_threshold = to_int(val);
  else if (key == "qp_table") {
    const auto v = list(udc::kQpTableEntries);
    std::copy(v.begin(), v.end(), c.qp_table.begin());
  } else if (key == "thresh") {
    const auto v = list(udc::kNumThresholds);
    std::copy(v.begin(), v.end(), c.thresh_frac.begin());
  } else if (key == "table") {
    apply_table(c, val);
  } else {
    throw std::runtime_error("unknown configuration key " + key);
  }
}

// CASE FILE
CaseSpec read_case(const std::string& path, const std::vector<std::string>& corpus_names) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot read case file " + path);
  Parser p(corpus_names);
  std::string base = path.substr(path.find_last_of('/') + 1);
  p.spec.name = base.substr(0, base.find('.'));
  std::string text;
  int number = 0;
  while (std::getline(in, text)) {
    ++number;
    const size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream ss(text);
    std::vector<std::string> words;
    std::string word;
    while (ss >> word) words.push_back(word);
    if (words.empty()) continue;
    try {
      p.line(words);
    } catch (const std::exception& err) {
      throw std::runtime_error(path + ":" + std::to_string(number) + ": " + err.what());
    }
  }
  return p.spec;
}

// RANDOM RUNS
namespace {

// Content for frames with ICH or BP on: lines that repeat with a period of 3
// to 32 pixels, and few colours. These frames stay out of the general draw.
const std::vector<std::string> kRepeatImages = {"repeat_lines", "repeat_bands"};
const std::vector<std::string> kFewColourImages = {"palette"};

// Frames added for directed cases only, so that the random draws keep their content
const std::vector<std::string> kDirectedImages = {"extremes"};

// Widest picture of the chroma and bp draws, which the other draws reach as well
constexpr int kWidestPicture = 1024;

bool listed(const std::vector<std::string>& list, const std::string& name) {
  return std::find(list.begin(), list.end(), name) != list.end();
}

}  // namespace

RunSpec random_run(unsigned seed, const std::vector<std::string>& corpus_names, RandomDraw draw, bool& tools_next) {
  const bool formats = draw == RandomDraw::Formats;
  std::mt19937 rng(seed);
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };

  // The tools, their content and the resets draw from a second generator, so
  // the geometry, format, rate, tables and stimulus of a seed do not move.
  std::seed_seq tool_seed{seed, 0x1c4bu};
  std::mt19937 tool_rng(tool_seed);
  auto tool_pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(tool_rng); };
  auto tool_chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(tool_rng) < p; };

  std::vector<std::string> general;
  std::vector<std::string> repeat_images;
  std::vector<std::string> few_colour_images;
  for (const std::string& name : corpus_names) {
    if (listed(kDirectedImages, name)) continue;
    if (listed(kRepeatImages, name)) repeat_images.push_back(name);
    else if (listed(kFewColourImages, name)) few_colour_images.push_back(name);
    else general.push_back(name);
  }
  auto tool_image = [&](const std::vector<std::string>& list) {
    return list[static_cast<size_t>(tool_pick(0, static_cast<int>(list.size()) - 1))];
  };

  // ICH and BP together in every other 4:4:4 set of the case
  auto add_tools = [&](udc::Config& c) {
    if (c.chroma != udc::kChroma444) return;
    const bool on = tools_next;
    tools_next = !tools_next;
    if (!on) return;
    udc::Config with = c;
    with.ich_en = true;
    with.bp_en = true;
    udc::Derived drv;
    if (udc::derive(with, drv) == udc::Status::Ok) c = with;
  };

  // qp table, thresholds and flatness, in the order every draw takes them
  auto random_tables = [&](udc::Config& c) {
    const int qp_max = 2 * (c.bpc - 1);
    int q = 0;
    for (int i = 0; i < udc::kQpTableEntries; ++i) {
      q = std::min(qp_max + 2, q + pick(0, 3));
      c.qp_table[i] = q;
    }
    int t = 0;
    for (int i = 0; i < udc::kNumThresholds; ++i) {
      t = std::min(255, t + pick(0, 30));
      c.thresh_frac[i] = t;
    }
    c.flat_qp = pick(0, qp_max);
    c.flat_threshold = pick(0, 8);
    c.first_line_offset = pick(-3, 3);
  };

  // bpp16 values the set validates with, lowest first
  auto legal_rates = [](udc::Config c) {
    std::vector<int> rates;
    for (c.bpp16 = udc::kMinBpp16; c.bpp16 <= udc::kMaxBpp16; ++c.bpp16) {
      udc::Derived drv;
      if (udc::derive(c, drv) == udc::Status::Ok) rates.push_back(c.bpp16);
    }
    return rates;
  };

  // Geometry within the validation limits. Two or more columns start at 32
  // pixels, because narrower slices fail code 8 at almost every rate there.
  auto random_geometry = [&](udc::Config& c) {
    const int bpcs[3] = {8, 10, 12};
    c.bpc = bpcs[pick(0, 2)];
    const int m = pick(1, 4);
    c.slice_width = 4 * pick(m > 1 ? 8 : 4, kWidestPicture / (4 * m));
    c.pic_width = m * c.slice_width;
    c.slice_height = pick(8, 16);
    c.pic_height = c.slice_height * pick(1, 2);
    c.gap = chance(0.5) ? 0 : pick(1, 64);
  };

  // 4:2:2 and 4:2:0 with a rate drawn from those the geometry validates with
  auto chroma_config = [&]() {
    for (;;) {
      udc::Config c;
      c.ycbcr = true;
      c.chroma = chance(0.5) ? udc::kChroma422 : udc::kChroma420;
      random_geometry(c);
      random_tables(c);
      const std::vector<int> rates = legal_rates(c);
      if (rates.empty()) continue;
      c.bpp16 = rates[static_cast<size_t>(pick(0, static_cast<int>(rates.size()) - 1))];
      return c;
    }
  };

  // 4:4:4 with BP on, ICH on or off, and a rate from the upper half of those
  // the geometry validates with
  auto bp_config = [&]() {
    for (;;) {
      udc::Config c;
      c.ycbcr = chance(0.3);
      c.bp_en = true;
      c.ich_en = chance(0.5);
      random_geometry(c);
      random_tables(c);
      const std::vector<int> rates = legal_rates(c);
      if (rates.empty()) continue;
      const int upper = static_cast<int>(rates.size()) / 2;
      c.bpp16 = rates[static_cast<size_t>(pick(upper, static_cast<int>(rates.size()) - 1))];
      return c;
    }
  };

  auto random_config = [&]() {
    if (draw == RandomDraw::Chroma) return chroma_config();
    if (draw == RandomDraw::Bp) return bp_config();
    for (;;) {
      udc::Config c;
      const int bpcs[3] = {8, 10, 12};
      c.bpc = bpcs[pick(0, 2)];
      c.ycbcr = chance(formats ? 0.5 : 0.3);
      if (formats) {
        c.chroma = c.ycbcr ? pick(0, 2) : udc::kChroma444;
        c.ich_en = c.chroma == udc::kChroma444 && chance(0.6);
        c.bp_en = c.chroma == udc::kChroma444 && chance(0.6);
      }
      const int m = pick(1, 4);
      c.slice_width = 4 * pick(4, 256 / m);
      c.pic_width = m * c.slice_width;
      c.slice_height = pick(8, 16);
      c.pic_height = c.slice_height * pick(1, 2);
      c.bpp16 = pick(96, 192);
      c.gap = chance(0.5) ? 0 : pick(1, 64);
      random_tables(c);
      udc::Derived drv;
      if (udc::derive(c, drv) == udc::Status::Ok) return c;
    }
  };

  RunSpec r;
  r.label = "seed " + std::to_string(seed);
  const bool tool_turns = draw == RandomDraw::Plain || draw == RandomDraw::Formats;
  r.configs.push_back(random_config());
  if (tool_turns) add_tools(r.configs.back());
  const int frames = pick(1, 2);
  for (int f = 0; f < frames; ++f) {
    if (f > 0 && chance(0.5)) {
      r.configs.push_back(random_config());
      if (tool_turns) add_tools(r.configs.back());
    }
    FrameSpec fs;
    fs.image = general.empty() ? "" : general[pick(0, static_cast<int>(general.size()) - 1)];
    fs.cfg = static_cast<int>(r.configs.size()) - 1;
    fs.commit_before = f == 0 || fs.cfg != r.frames.back().cfg;
    const udc::Config& c = r.configs[static_cast<size_t>(fs.cfg)];
    if (draw == RandomDraw::Bp && !repeat_images.empty()) {
      fs.image = tool_image(repeat_images);
    } else if (c.ich_en || c.bp_en) {
      const int kind = tool_pick(0, 9);
      if (kind < 7 && !repeat_images.empty()) fs.image = tool_image(repeat_images);
      else if (kind < 8 && !few_colour_images.empty()) fs.image = tool_image(few_colour_images);
    }
    r.frames.push_back(fs);
  }

  // reset in the middle of a frame that the run repeats after it
  if (tool_chance(0.3)) {
    FrameSpec cut = r.frames.front();
    Action a;
    a.kind = Action::Reset;
    a.frame = 0;
    a.line = tool_pick(0, r.configs[static_cast<size_t>(cut.cfg)].pic_height - 1);
    r.frames.insert(r.frames.begin(), cut);
    r.actions.push_back(a);
  }

  // stimulus
  const int source_kind = pick(0, 2);
  int gap_limit = r.configs[0].gap;
  for (const udc::Config& c : r.configs) gap_limit = std::min(gap_limit, c.gap);
  if (source_kind == 0) {
    r.source.mode = SourceSpec::Full;
  } else if (source_kind == 1) {
    r.source.mode = SourceSpec::Gap;
    r.source.gap = gap_limit > 0 ? pick(1, gap_limit) : 0;
  } else {
    r.source.mode = SourceSpec::Random;
    r.source.prob = 0.05 * pick(1, 6);
    r.source.max = pick(1, 12);
  }
  if (chance(0.5)) {
    r.sink.mode = SinkPattern::Always;
  } else {
    r.sink.mode = SinkPattern::Random;
    r.sink.prob = 0.6 + 0.1 * pick(0, 4);
  }
  r.check_latency = r.source.mode != SourceSpec::Random && r.sink.mode == SinkPattern::Always;
  r.irq_allowed = r.sink.mode == SinkPattern::Always ? 0u : static_cast<uint32_t>(kIrqUnderflow);
  return r;
}

}  // namespace udc_tb
