// Calibration testbench cases

#include "cal_cases.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

namespace mrt::tb {

namespace {

constexpr uint64_t kCyclesPerUs = 400;
constexpr uint64_t kStartupBudget = 1000 * kCyclesPerUs;
constexpr uint64_t kGiveUpBudget = 50 * kCyclesPerUs;

// Outside CALIBRATE each of the three retries waits up to two windows for its start
constexpr uint64_t kHeldGiveUpBudget = kGiveUpBudget + 3 * 2 * kFrameCycles;
constexpr uint32_t kAllLines = (1u << kLines) - 1u;
constexpr uint64_t kPsPerUs = 1000000;

std::string format(const char* pattern, long long a = 0, long long b = 0, long long c = 0, long long d = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, pattern, a, b, c, d);
  return buffer;
}

void progress(Context& ctx, const std::string& text) {
  std::printf("  [%8.1f us] %s\n", static_cast<double>(ctx.bench.cycle()) / kCyclesPerUs, text.c_str());
  std::fflush(stdout);
}

// Wait for a condition, scoring a miss when it does not come
bool wait_for(Context& ctx, const std::function<bool()>& done, uint64_t cycles, const std::string& what) {
  const bool seen = ctx.bench.run_until(done, cycles);
  ctx.expect.score(seen, format("cycle %lld: ", (long long)ctx.bench.cycle()) + what + " did not happen within " +
                             std::to_string(cycles) + " cycles");
  return seen;
}

// Reset the block and its neighbours and leave the rail off
void power_on(Context& ctx) {
  ctx.bench.reset(4);
  ctx.bench.run_cycles(8);
}

// Startup ends once every enabled line and the replica has finished its first attempt
void check_startup_end(Context& ctx, uint64_t from) {
  CalBench& bench = ctx.bench;
  uint64_t last_first = 0;
  bool every = true;
  for (int line = 0; line < kLines; ++line) {
    if (line < kPhases && !(bench.in.phase_en >> line & 1u)) continue;
    uint64_t first = 0;
    for (const Result& result : ctx.model.results_of(line)) {
      if (result.cycle > from && !result.aborted) {
        first = result.cycle;
        break;
      }
    }
    every = every && first != 0;
    last_first = std::max(last_first, first);
  }
  ctx.expect.score(every && bench.cycle() >= last_first && bench.cycle() <= last_first + 8,
                   format("startup done at cycle %lld, last first attempt ended at %lld", (long long)bench.cycle(),
                          (long long)last_first));
}

// Enable the rail and wait for the startup calibration to end
uint64_t start_rail(Context& ctx) {
  CalBench& bench = ctx.bench;
  bench.rail(kRailCalibrate);
  const uint64_t from = bench.cycle();
  progress(ctx, "rail enabled, startup calibration");
  wait_for(ctx, [&] { return bench.out().all_done; }, kStartupBudget, "end of startup calibration");
  progress(ctx, "startup calibration ended");
  check_startup_end(ctx, from);
  return from;
}

void regulate(Context& ctx) {
  ctx.bench.rail(kRailSoftstart);
  ctx.bench.run_cycles(200);
  ctx.bench.rail(kRailRegulate);
}

// The last finished attempt of a line
Result last_result(Context& ctx, int line) {
  const auto list = ctx.model.results_of(line);
  if (list.empty()) return Result{0, line, -1};
  return list.back();
}

void expect_pass(Context& ctx, uint32_t lines, const std::string& what) {
  for (int line = 0; line < kLines; ++line) {
    if (!((lines >> line) & 1u)) continue;
    const Result result = last_result(ctx, line);
    ctx.expect.score(result.cause == 0 && !result.aborted,
                     format("line %lld: last result cause %lld", line, result.cause) + " (" + what + ")");
  }
}

// Power up, start the rail and wait for regulation
void reach_regulation(Context& ctx) {
  power_on(ctx);
  start_rail(ctx);
  regulate(ctx);
}

// Every result of a line carries this cause until the give-up, inside the budget
void expect_give_up(Context& ctx, int line, int cause, uint64_t from_cycle, uint64_t budget) {
  wait_for(ctx, [&] { return ctx.model.gave_up_cycle(line) > from_cycle; }, budget * 2,
           format("give-up of line %lld", line));
  int failures = 0;
  for (const Result& result : ctx.model.results_of(line)) {
    if (result.cycle < from_cycle) continue;
    ++failures;
    ctx.expect.score(result.cause == cause, format("line %lld: cause %lld, expected %lld", line, result.cause, cause));
  }
  ctx.expect.score(failures == 4, format("line %lld: %lld failed attempts before give-up", line, failures));
  const uint64_t took = ctx.model.gave_up_cycle(line) - from_cycle;
  ctx.expect.score(ctx.model.gave_up_cycle(line) > from_cycle && took <= budget,
                   format("line %lld: give-up %lld cycles after the fault, limit %lld", line, (long long)took,
                          (long long)budget));
  progress(ctx, format("line %lld gave up after %lld attempts, %lld ns", line, failures, (long long)(took * 5 / 2)));
}

// Effective process of a line set to a value
void set_process(CalBench& bench, int line, double process) {
  bench.ring(line).scale = process / bench.line(line).process_factor();
}

// Largest code whose count reaches the target, for a line at the current temperature
int natural_code(CalBench& bench, int line) {
  const double temp_c = bench.temp_now();
  int best = 0;
  for (int code = 0; code < 64; ++code) {
    const double count = 1.024e7 / bench.ring(line).period_ps(code, temp_c, 0);
    if (count >= bench.in.cfg.target) best = code;
  }
  return best;
}

// Stop a line, fall its phase back and wait for the retry of the failed recovery attempt to be held
void hold_first_retry(Context& ctx, int phase, uint64_t stop_cycles) {
  CalBench& bench = ctx.bench;
  RingFaults& faults = bench.ring(phase).faults;
  faults.stuck = true;
  faults.stuck_at_ps = bench.now_ps();
  faults.stuck_until_ps = stop_cycles == kNeverPs ? kNeverPs : bench.now_ps() + stop_cycles * kPeriodPs;
  bench.fallback(phase);
  progress(ctx, format("line %lld stopped, fallback of phase %lld with a recovery start", phase, phase));
  wait_for(ctx, [&] { return ctx.model.retry_held(phase); }, 4000, format("held retry of line %lld", phase));
  ctx.expect.score(!(bench.out().busy >> phase & 1u), format("line %lld busy while its retry is held", phase));
}

// Fail an attempt on a stopped line and move the rail in the cycle that its retry is answered
void retry_meets_rail(Context& ctx, int phase, int rail) {
  CalBench& bench = ctx.bench;
  bench.answer_min_cycles = 2;
  bench.answer_max_cycles = 2;
  RingFaults& faults = bench.ring(phase).faults;
  faults.stuck = true;
  faults.stuck_at_ps = bench.now_ps();
  faults.stuck_until_ps = kNeverPs;
  bench.fallback(phase);
  wait_for(ctx, [&] { return bench.out().result_valid >> phase & 1u; }, 4000,
           format("failed recovery attempt of line %lld", phase));
  bench.rail(rail);
  bench.step();
  ctx.expect.score((bench.in.retry >> phase & 1u) && bench.in.rail_state == rail,
                   format("retry of line %lld and the rail move not in one cycle", phase));
  progress(ctx, format("retry of line %lld answered as the rail entered state %lld", phase, rail));
  bench.answer_min_cycles = 1;
  bench.answer_max_cycles = 8;
}

// Count the attempts of a line that ended with a result, not an abort
size_t finished(Context& ctx, int line) {
  size_t count = 0;
  for (const Result& result : ctx.model.results_of(line)) count += result.aborted ? 0 : 1;
  return count;
}

// Move the rail with a retry held: nothing starts, the count starts again and GAVE_UP stays clear
void expect_drop(Context& ctx, int phase, int rail, const std::string& what) {
  CalBench& bench = ctx.bench;
  const size_t before = finished(ctx, phase);
  bench.rail(rail);
  progress(ctx, "rail to " + what + " with the retry held");
  bool started = false;
  bench.run_until([&] { return started = started || (bench.out().busy >> phase & 1u); }, 3 * kFrameCycles);
  ctx.expect.score(!started && finished(ctx, phase) == before && !ctx.model.retry_held(phase),
                   "held retry started or still held after the rail entered " + what);
  ctx.expect.score(!(bench.out().busy >> phase & 1u) && !bench.out().table[phase].gave_up,
                   format("line %lld after the drop: busy %lld gave_up %lld", phase, bench.out().busy >> phase & 1u,
                          bench.out().table[phase].gave_up));
  ctx.expect.score(!(bench.in.fine_mode >> phase & 1u), "phase in fine mode after the drop");
}

// Glitch edges in the middle of one window of a line
void glitch_window(Context& ctx, int line, int64_t index, int edges) {
  const int64_t middle = ctx.model.window_start(index) + kWindowCycles / 2;
  for (int edge = 0; edge < edges; ++edge) {
    const int64_t cycle = middle - 1000 + edge * (2000 / std::max(edges, 1));
    ctx.bench.ring(line).add_glitch(static_cast<uint64_t>(cycle) * kPeriodPs + 700);
  }
}

// Wait for a line's SAR to show its windows, then glitch a verify window
bool glitch_verify(Context& ctx, int line, int which, int edges) {
  CalBench& bench = ctx.bench;
  const bool placed = bench.run_until([&] { return ctx.model.attempt_first_window(line) != kNoWindow; }, 30000);
  if (!placed) return false;
  glitch_window(ctx, line, ctx.model.attempt_first_window(line) + 6 + which, edges);
  return true;
}

// Startup of every line at one seed and spread
void startup_case(Context& ctx, bool extremes) {
  CalBench& bench = ctx.bench;
  if (extremes) {
    for (int line = 0; line < kLines; ++line) set_process(bench, line, line % 2 == 0 ? 0.65 : 1.35);
  }
  for (int line = 0; line < kLines; ++line) {
    char text[128];
    std::snprintf(text, sizeof text, "line %d: process %.2f, natural code %d", line,
                  bench.line(line).process_factor() * bench.ring(line).scale, natural_code(bench, line));
    progress(ctx, text);
  }
  power_on(ctx);
  const uint64_t from = start_rail(ctx);
  expect_pass(ctx, kAllLines, "startup");
  uint64_t last = 0;
  for (int line = 0; line < kLines; ++line) last = std::max(last, last_result(ctx, line).cycle);
  ctx.expect.score(last > from && last - from <= 1000 * kCyclesPerUs,
                   format("every line calibrated %lld cycles after rail enable, limit 1 ms", (long long)(last - from)));
  progress(ctx, format("all nine lines passed in %lld us", (long long)((last - from) / kCyclesPerUs)));

  // Regulate for a few windows with the replica tracking
  regulate(ctx);
  bench.run_cycles(6 * kFrameCycles);
  ctx.expect.score(ctx.model.tracking(), "replica not tracking after startup");
}

// Boundary codes within one count of the target, several placements in a row
void boundary_case(Context& ctx, int rounds) {
  CalBench& bench = ctx.bench;
  std::mt19937_64 random(ctx.seed * 77 + 3);
  std::uniform_real_distribution<double> offset(-1.0, 1.0);
  std::uniform_int_distribution<int> code(12, 52);
  int attempts = 0;
  for (int round = 0; round < rounds; ++round) {
    for (int line = 0; line < kLines; ++line) {
      const int boundary = code(random);
      bench.place_code(line, boundary, bench.in.cfg.target + offset(random));
    }
    power_on(ctx);
    start_rail(ctx);
    expect_pass(ctx, kAllLines, format("boundary round %lld", round));
    attempts += kLines;
    bench.rail(kRailOff);
    bench.run_cycles(16);
  }
  for (const Result& result : ctx.model.results()) {
    ctx.expect.score(result.cause == 0, format("line %lld: cause %lld at a boundary placement", result.line,
                                               result.cause));
  }
  progress(ctx, format("%lld attempts at boundary placements", attempts));
}

// A line faulted from the start gives up inside the budget while the rest pass
void fault_at_enable(Context& ctx, int line, int cause, bool command_in_wait = false) {
  CalBench& bench = ctx.bench;
  power_on(ctx);
  bench.rail(kRailCalibrate);
  wait_for(ctx, [&] { return (bench.out().ring_en >> line) & 1u; }, 64, "ring enable");
  const uint64_t from = bench.cycle();

  // A CAL_CTRL start while the first failure waits for its answer changes nothing
  if (command_in_wait) {
    bench.answer_min_cycles = 6;
    wait_for(ctx, [&] { return !ctx.model.results_of(line).empty(); }, 2000, "first failed attempt");
    bench.cal_ctrl(1u << line);
    progress(ctx, format("CAL_CTRL start on line %lld while its failure waits for an answer", line));
  }
  expect_give_up(ctx, line, cause, from, kGiveUpBudget);
  wait_for(ctx, [&] { return bench.out().all_done; }, kStartupBudget, "end of startup calibration");
  check_startup_end(ctx, from);
  expect_pass(ctx, kAllLines & ~(1u << line), "other lines");
  bench.run_cycles(64);
  ctx.expect.score((bench.out().failed >> line & 1u) && !(bench.out().passed >> line & 1u) &&
                       (bench.out().passed | (1u << line)) == kAllLines,
                   format("CAL_RESULT passed 0x%llx failed 0x%llx", bench.out().passed, bench.out().failed));
  const TableEntry& entry = bench.out().table[line];
  ctx.expect.score(entry.gave_up && !entry.passed && entry.retries == 3 && entry.cause == cause,
                   format("CAL_TABLE[%lld] after give-up: gave_up %lld retries %lld cause %lld", line, entry.gave_up,
                          entry.retries, entry.cause));
}

// A line whose every attempt fails the same way
void persistent_case(Context& ctx, int line, int cause) {
  CalBench& bench = ctx.bench;
  power_on(ctx);
  const uint64_t from = start_rail(ctx);
  regulate(ctx);
  expect_give_up(ctx, line, cause, from, 1000 * kCyclesPerUs);
  expect_pass(ctx, kAllLines & ~(1u << line), "other lines");
  ctx.expect.score((bench.in.fine_mode >> line & 1u) == 0, format("phase %lld left in fine mode", line));
}


// Wait for the replica to track, then return the next full window
int64_t next_tracking_window(Context& ctx) {
  wait_for(ctx, [&] { return ctx.model.tracking(); }, kStartupBudget, "replica tracking");
  return ctx.model.window_index(static_cast<int64_t>(ctx.bench.cycle())) + 1;
}

// Ramp the temperature up and back with one phase coarse-only and one recalibrating
void ramp_case(Context& ctx) {
  CalBench& bench = ctx.bench;
  const int coarse = 2;
  const int recal = 6;
  bench.ring(coarse).faults.stuck = true;
  reach_regulation(ctx);
  const uint64_t now = bench.now_ps();
  bench.temp.points = {{now, 25.0}, {now + 700 * kPsPerUs, 95.0}, {now + 1400 * kPsPerUs, 25.0}};
  progress(ctx, "temperature 25 C to 95 C and back over 1.4 ms, phase 2 coarse-only");
  bench.run_cycles(150 * kCyclesPerUs);

  // Recalibrate one phase while the replica steps
  const size_t before = ctx.model.results_of(recal).size();
  const size_t steps_before = ctx.model.steps().size();
  bench.shed(recal);
  progress(ctx, "phase 6 taken out and recalibrated during the ramp");
  wait_for(ctx, [&] { return ctx.model.results_of(recal).size() > before; }, 200 * kCyclesPerUs,
           "end of the recalibration");
  ctx.expect.score(ctx.model.steps().size() > steps_before, "no replica step during the recalibration");
  bench.run_cycles(150 * kCyclesPerUs);
  bench.add(recal);
  progress(ctx, "phase 6 added back");

  bench.run_cycles(1200 * kCyclesPerUs);
  int up = 0;
  int down = 0;
  for (const ReplicaStep& step : ctx.model.steps()) (step.direction > 0 ? up : down)++;
  progress(ctx, format("replica stepped up %lld times and down %lld times", up, down));
  ctx.expect.score(up >= 3 && down >= 3, format("replica steps up %lld, down %lld, both expected at least 3", up, down));
  expect_pass(ctx, kAllLines & ~(1u << coarse), "phases and replica still calibrated");
  ctx.expect.score(!(bench.in.fine_mode >> coarse & 1u), "phase 2 left coarse-only mode");
}

std::vector<Case> build_cases() {
  std::vector<Case> list;

  // Clean startups
  list.push_back({"startup", 200000, 0.35, [](Context& ctx) { startup_case(ctx, false); }});
  list.push_back({"startup_nominal", 200000, 0.0, [](Context& ctx) { startup_case(ctx, false); }});
  list.push_back({"startup_extremes", 200000, 0.35, [](Context& ctx) { startup_case(ctx, true); }});
  list.push_back({"boundary", 2000000, 0.35, [](Context& ctx) { boundary_case(ctx, 8); }});

  // Ring faults at enable
  list.push_back({"stuck_low", 200000, 0.35, [](Context& ctx) {
                    ctx.bench.ring(3).faults.stuck = true;
                    fault_at_enable(ctx, 3, kCauseStopped);
                  }});
  list.push_back({"stuck_high", 200000, 0.35, [](Context& ctx) {
                    ctx.bench.ring(6).faults.stuck = true;
                    ctx.bench.ring(6).faults.stuck_high = true;
                    fault_at_enable(ctx, 6, kCauseStopped, true);
                  }});
  list.push_back({"runaway", 200000, 0.35, [](Context& ctx) {
                    ctx.bench.ring(2).faults.fast = true;
                    ctx.bench.ring(2).faults.fast_period_ps = 2222.0;
                    fault_at_enable(ctx, 2, kCauseRunaway);
                  }});
  list.push_back({"step_over_two", 200000, 0.35, [](Context& ctx) {
                    ctx.bench.ring(kReplica).faults.fast = true;
                    ctx.bench.ring(kReplica).faults.fast_period_ps = 800.0;
                    fault_at_enable(ctx, kReplica, kCauseRunaway);
                  }});

  // Ring stopping in the middle of a SAR window
  list.push_back({"stop_mid_sar", 200000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    power_on(ctx);
                    bench.rail(kRailCalibrate);
                    const int line = 5;
                    wait_for(ctx, [&] { return ctx.model.attempt_first_window(line) != kNoWindow; }, 30000, "SAR windows");
                    const int64_t window = ctx.model.attempt_first_window(line) + 2;
                    const int64_t stop = ctx.model.window_start(window) + 1500;
                    bench.ring(line).faults.stuck = true;
                    bench.ring(line).faults.stuck_at_ps = static_cast<uint64_t>(stop) * kPeriodPs + 333;
                    progress(ctx, format("line %lld stops in SAR window 3 at cycle %lld", line, stop));
                    bench.run_until([&] { return static_cast<int64_t>(bench.cycle()) >= stop; }, 20000);
                    expect_give_up(ctx, line, kCauseStopped, bench.cycle(), kGiveUpBudget);
                    wait_for(ctx, [&] { return bench.out().all_done; }, kStartupBudget, "end of startup calibration");
                    expect_pass(ctx, kAllLines & ~(1u << line), "other lines");
                  }});

  // Bracket failure from a non-monotonic trim law, every attempt
  list.push_back({"trim_nonmono", 800000, 0.35, [](Context& ctx) {
                    const int line = 2;
                    const int code = natural_code(ctx.bench, line) + 1;
                    ctx.bench.set_nonmono(line, code, 0.83);
                    progress(ctx, format("line %lld: code %lld made short", line, code));
                    persistent_case(ctx, line, kCauseBracket);
                  }});

  // SAR ending on either rail
  list.push_back({"sar_rail_low", 800000, 0.35, [](Context& ctx) {
                    set_process(ctx.bench, 4, 1.8);
                    persistent_case(ctx, 4, kCauseRail);
                  }});
  list.push_back({"sar_rail_high", 800000, 0.35, [](Context& ctx) {
                    set_process(ctx.bench, 1, 0.55);
                    persistent_case(ctx, 1, kCauseRail);
                  }});

  // Verify glitch on a phase line: one attempt, then within tolerance on two others
  list.push_back({"verify_glitch", 400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    power_on(ctx);
                    bench.rail(kRailCalibrate);
                    bool placed = glitch_verify(ctx, 1, 1, 10);
                    placed = placed && ctx.model.attempt_first_window(0) != kNoWindow &&
                             ctx.model.attempt_first_window(7) != kNoWindow;
                    ctx.expect.score(placed, "verify windows of lines 0, 1 and 7 not placed");
                    if (!placed) return;
                    glitch_window(ctx, 0, ctx.model.attempt_first_window(0) + 6, 3);
                    glitch_window(ctx, 7, ctx.model.attempt_first_window(7) + 7, 3);
                    progress(ctx, "line 1: 10 extra edges on k again; lines 0 and 7: 3 on k and on k again");
                    wait_for(ctx, [&] { return bench.out().all_done; }, kStartupBudget, "end of startup calibration");
                    wait_for(ctx, [&] { return last_result(ctx, 1).cause == 0; }, 200000, "pass of line 1 on retry");
                    const auto results = ctx.model.results_of(1);
                    ctx.expect.score(results.size() == 2 && results[0].cause == kCauseGlitch,
                                     format("line 1: %lld results, first cause %lld, expected a glitch then a pass",
                                            (long long)results.size(), results.empty() ? -1 : results[0].cause));
                    ctx.expect.score(ctx.model.results_of(0).size() == 1 && ctx.model.results_of(7).size() == 1,
                                     "lines 0 and 7 needed a retry for a difference within GLITCH_TOL");
                    // Edges that would land next to a ring edge are left out, and the model counts the rest
                    ctx.expect.score(bench.ring(1).glitches_applied().size() >= 7 &&
                                         bench.ring(0).glitches_applied().size() >= 2 &&
                                         bench.ring(7).glitches_applied().size() >= 2,
                                     format("glitch edges applied: %lld on line 1, %lld on line 0, %lld on line 7",
                                            (long long)bench.ring(1).glitches_applied().size(),
                                            (long long)bench.ring(0).glitches_applied().size(),
                                            (long long)bench.ring(7).glitches_applied().size()));
                    expect_pass(ctx, kAllLines, "every line");
                  }});
  list.push_back({"verify_glitch_persistent", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    power_on(ctx);
                    const uint64_t from = bench.cycle();
                    bench.rail(kRailCalibrate);
                    for (int attempt = 0; attempt < 4; ++attempt) {
                      bench.run_until([&] { return ctx.model.line_busy(3); }, 64);
                      ctx.expect.score(glitch_verify(ctx, 3, 1, 12), format("attempt %lld not placed", attempt));
                      bench.run_until([&] { return !ctx.model.line_busy(3); }, 60000);
                      bench.run_cycles(12);
                    }
                    expect_give_up(ctx, 3, kCauseGlitch, from, 1000 * kCyclesPerUs);
                    expect_pass(ctx, kAllLines & ~(1u << 3), "other lines");
                  }});

  // Replica tracking
  list.push_back({"replica_ramp", 1000000, 0.35, [](Context& ctx) { ramp_case(ctx); }});
  list.push_back({"replica_glitch", 400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    reach_regulation(ctx);
                    int64_t window = next_tracking_window(ctx) + 2;
                    glitch_window(ctx, kReplica, window, 3);
                    glitch_window(ctx, kReplica, window + 2, 10);
                    progress(ctx, format("replica: 3 extra edges in window %lld, 10 in window %lld", window, window + 2));
                    wait_for(ctx, [&] { return ctx.model.glitch_windows_seen() > 0; }, 6 * kFrameCycles,
                             "measurement glitch on the replica");
                    const Result glitch = last_result(ctx, kReplica);
                    ctx.expect.score(glitch.tracking && glitch.cause == kCauseGlitch,
                                     format("replica result cause %lld, expected a tracking glitch", glitch.cause));
                    const int64_t raised = ctx.model.window_index(static_cast<int64_t>(glitch.cycle));
                    ctx.expect.score(raised == window + 2, format("glitch raised after window %lld, placed in %lld",
                                                                  raised - 1, window + 2));
                    ctx.expect.score(ctx.model.steps().empty(), "replica stepped at constant temperature");
                    wait_for(ctx, [&] { return ctx.model.tracking(); }, 20 * kFrameCycles, "replica tracking again");
                    bench.run_cycles(4 * kFrameCycles);
                    expect_pass(ctx, kAllLines, "every line");
                  }});
  list.push_back({"replica_drift", 1000000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    reach_regulation(ctx);
                    const uint64_t now = bench.now_ps();
                    bench.temp.points = {{now, 25.0}, {now + 1800 * kPsPerUs, 145.0}};
                    progress(ctx, "temperature 25 C to 145 C over 1.8 ms, 1.5 times the usual drift");
                    wait_for(ctx,
                             [&] {
                               for (const Result& result : ctx.model.results_of(kReplica)) {
                                 if (result.cause == kCauseDrift) return true;
                               }
                               return false;
                             },
                             2000 * kCyclesPerUs, "replica drift");
                    int steps = static_cast<int>(ctx.model.steps().size());
                    progress(ctx, format("replica drift raised after %lld steps", steps));
                    ctx.expect.score(steps >= bench.in.cfg.drift_bound,
                                     format("replica drift after only %lld steps", steps));
                    wait_for(ctx, [&] { return ctx.model.tracking(); }, 40 * kFrameCycles, "replica recalibrated");
                    bench.run_cycles(4 * kFrameCycles);
                  },
                  0.0015});
  list.push_back({"replica_freeze", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    reach_regulation(ctx);
                    const int64_t first = next_tracking_window(ctx);
                    for (int64_t window = first; window < first + 80; window += 2) {
                      glitch_window(ctx, kReplica, window, 8);
                    }
                    progress(ctx, "replica: 8 extra edges in every other window");
                    const uint64_t from = bench.cycle();
                    expect_give_up(ctx, kReplica, kCauseGlitch, from, 600 * kCyclesPerUs);
                    ctx.expect.score(bench.in.track_freeze, "tracking not frozen after the replica gave up");
                    const uint64_t now = bench.now_ps();
                    bench.temp.points = {{now, 25.0}, {now + 300 * kPsPerUs, 85.0}};
                    const size_t steps = ctx.model.steps().size();
                    const int code = bench.out().trim[kReplica];
                    bench.run_cycles(350 * kCyclesPerUs);
                    ctx.expect.score(ctx.model.steps().size() == steps && bench.out().trim[kReplica] == code,
                                     "replica moved after giving up");
                  }});

  // Deltas queued while every phase is in a long pulse
  list.push_back({"handoff", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    bench.pulse_cycles = 400;
                    bench.off_min_cycles = 6;
                    bench.off_max_cycles = 12;
                    reach_regulation(ctx);
                    const uint64_t now = bench.now_ps();
                    bench.temp.points = {{now, 25.0}, {now + 600 * kPsPerUs, 90.0}};
                    progress(ctx, "pulses of 400 cycles, temperature 25 C to 90 C over 600 us");
                    bench.run_cycles(700 * kCyclesPerUs);
                    const size_t steps = ctx.model.steps().size();
                    progress(ctx, format("%lld replica steps handed to the phases", (long long)steps));
                    ctx.expect.score(steps >= 3, format("only %lld replica steps", (long long)steps));
                    bench.run_cycles(2000);
                  }});

  // Reset in the middle of a SAR window, then a command in the first cycle after it
  list.push_back({"reset_mid_sar", 400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    power_on(ctx);
                    bench.rail(kRailCalibrate);
                    wait_for(ctx, [&] { return ctx.model.attempt_first_window(0) != kNoWindow; }, 30000, "SAR windows");
                    const int64_t middle = ctx.model.window_start(ctx.model.attempt_first_window(0) + 2) + 2000;
                    bench.run_until([&] { return static_cast<int64_t>(bench.cycle()) >= middle; }, 20000);
                    progress(ctx, "reset in SAR window 3");
                    bench.assert_reset();
                    bench.run_cycles(6);
                    bench.release_reset();
                    bench.step();
                    bench.step();
                    bench.cal_ctrl(kAllLines);
                    progress(ctx, "CAL_CTRL start with every line, first cycle after reset");
                    bench.step();
                    wait_for(ctx, [&] { return bench.out().busy == kAllLines; }, 4, "attempts on every line");
                    wait_for(ctx, [&] { return bench.out().busy == 0; }, kStartupBudget, "end of the attempts");
                    bench.run_cycles(16);
                    expect_pass(ctx, kAllLines, "after reset");
                    ctx.expect.score(!bench.out().all_done, "startup done shown with the rail off");
                  }});

  // Software calibration
  list.push_back({"cal_ctrl_rail_off", 400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    power_on(ctx);
                    const uint32_t mask = 0x0A5;
                    bench.cal_ctrl(mask);
                    wait_for(ctx, [&] { return bench.out().busy == mask; }, 4, "attempts on the masked lines");
                    bench.run_cycles(20000);
                    bench.cal_ctrl(mask | 0x002);
                    const auto before = ctx.model.results().size();
                    wait_for(ctx, [&] { return bench.out().busy == (mask | 0x002); }, 4, "attempt on line 1");
                    ctx.expect.score(ctx.model.results().size() == before, "a calibrating line restarted");
                    wait_for(ctx, [&] { return bench.out().busy == 0; }, kStartupBudget, "end of the attempts");
                    bench.run_cycles(16);
                    expect_pass(ctx, mask | 0x002, "masked lines");
                    for (int line = 0; line < kLines; ++line) {
                      if ((mask | 0x002) >> line & 1u) continue;
                      ctx.expect.score(ctx.model.results_of(line).empty(), format("unmasked line %lld ran", line));
                    }
                    ctx.expect.score((bench.out().passed & (mask | 0x002)) == (mask | 0x002),
                                     "CAL_RESULT.PASSED misses a masked line");
                  }});
  // CAL_CTRL on the replica in OFF, then the rail enabled during the attempt or as tracking begins
  list.push_back({"replica_command_then_rail", 1000000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const uint32_t mask = 1u << kReplica | 0x003;
                    struct Round {
                      int delay;
                      bool at_32;
                    };
                    const Round rounds[] = {{-1, false}, {0, false}, {1, false}, {2, false}, {0, true}, {1, true}};
                    for (const Round& round : rounds) {
                      if (round.at_32) bench.place_code(kReplica, 32, bench.in.cfg.target + 0.4);
                      power_on(ctx);
                      bench.cal_ctrl(mask);
                      wait_for(ctx, [&] { return bench.out().busy == mask; }, 4, "attempts on the masked lines");

                      // Enable the rail in the replica's first SAR window, or a few cycles after its result
                      if (round.delay < 0) {
                        wait_for(ctx, [&] { return ctx.model.attempt_first_window(kReplica) != kNoWindow; }, 30000,
                                 "SAR windows of the replica");
                      } else {
                        wait_for(ctx, [&] { return (bench.out().result_valid >> kReplica & 1u) != 0; },
                                 kStartupBudget, "result of the replica");
                        bench.run_cycles(static_cast<uint64_t>(round.delay));
                      }
                      const size_t before = finished(ctx, kReplica);
                      progress(ctx, round.delay < 0
                                        ? std::string("rail enabled during the replica's command attempt")
                                        : format("rail enabled %lld cycles after the replica's result at code %lld",
                                                 round.delay, bench.out().table[kReplica].code));
                      start_rail(ctx);
                      bench.run_cycles(64);
                      expect_pass(ctx, kAllLines, "startup after the command");
                      ctx.expect.score(finished(ctx, kReplica) == before + 1,
                                       format("replica finished %lld attempts in startup, expected 1",
                                              (long long)(finished(ctx, kReplica) - before)));
                      ctx.expect.score(!round.at_32 || bench.out().table[kReplica].code == 32,
                                       format("replica placed at code 32 passed at %lld",
                                              bench.out().table[kReplica].code));
                      bench.run_cycles(2 * kFrameCycles);
                      ctx.expect.score(ctx.model.tracking(), "replica not tracking after startup");
                      bench.rail(kRailOff);
                      bench.run_cycles(16);
                    }
                  }});

  // CAL_STATUS.DONE stays low until a failed line in OFF has passed its held retry
  list.push_back({"cal_ctrl_done_retry", 400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int line = 3;
                    const uint32_t mask = 0x0FF;
                    power_on(ctx);
                    RingFaults& faults = bench.ring(line).faults;
                    faults.stuck = true;
                    faults.stuck_at_ps = bench.now_ps();
                    faults.stuck_until_ps = bench.now_ps() + 2000 * kPeriodPs;
                    bench.cal_ctrl(mask);
                    progress(ctx, "CAL_CTRL start on lines 0 to 7 with line 3 stopped for 2000 cycles");

                    // Compute DONE as the register file does, and watch it until it rises
                    auto done = [&] {
                      const Outputs& out = bench.out();
                      return ((out.busy | out.waiting) == 0) && ((out.passed | out.failed) != 0);
                    };
                    bool waited = false;
                    bool held_seen = false;
                    wait_for(ctx, [&] { return (bench.out().busy & mask) == mask; }, 4, "attempts on the masked lines");
                    wait_for(ctx,
                             [&] {
                               held_seen = held_seen || ctx.model.retry_held(line);
                               waited = waited || (bench.out().waiting >> line & 1u);
                               return done();
                             },
                             kStartupBudget, "CAL_STATUS.DONE");
                    const TableEntry& entry = bench.out().table[line];
                    progress(ctx, format("DONE rose with line 3 at retries %lld passed %lld", entry.retries, entry.passed));
                    ctx.expect.score(waited && held_seen, "line 3 never waited for an answer or held its retry");
                    ctx.expect.score(entry.passed && !entry.gave_up && entry.retries == 1 && entry.cause == 0,
                                     format("CAL_TABLE[3] at DONE: passed %lld gave_up %lld retries %lld cause %lld",
                                            entry.passed, entry.gave_up, entry.retries, entry.cause));
                    ctx.expect.score(finished(ctx, line) == 2, format("line 3 finished %lld attempts, expected 2",
                                                                      (long long)finished(ctx, line)));
                    expect_pass(ctx, mask, "masked lines at DONE");
                  }});

  // A failure in CALIBRATE answered after the rail moved on still retries at once, a later one is held
  list.push_back({"retry_rule_at_result", 400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int line = 4;
                    power_on(ctx);
                    RingFaults& faults = bench.ring(line).faults;
                    faults.stuck = true;
                    faults.stuck_at_ps = bench.now_ps();
                    faults.stuck_until_ps = kNeverPs;
                    bench.answer_min_cycles = 8;
                    bench.answer_max_cycles = 8;
                    bench.rail(kRailCalibrate);
                    progress(ctx, "rail to CALIBRATE with line 4 stopped, answers 8 cycles after each result");
                    wait_for(ctx, [&] { return (bench.out().result_valid >> line & 1u) != 0; }, 4000,
                             "first failed attempt of line 4");
                    bench.rail(kRailSoftstart);
                    progress(ctx, "rail to SOFTSTART before the answer");
                    const bool at_once = bench.run_until([&] { return (bench.out().busy >> line & 1u) != 0; }, 16);
                    ctx.expect.score(at_once && bench.in.rail_state == kRailSoftstart && !ctx.model.retry_held(line),
                                     "retry of a failure in CALIBRATE did not start at once in SOFTSTART");
                    wait_for(ctx, [&] { return ctx.model.retry_held(line); }, 4000,
                             "held retry of the failure in SOFTSTART");
                    progress(ctx, "second failure, in SOFTSTART, holds its retry");
                    ctx.expect.score(!(bench.out().busy >> line & 1u) && (bench.out().waiting >> line & 1u),
                                     "line 4 busy, or not waiting, with its retry held");
                    bench.answer_min_cycles = 1;
                    bench.answer_max_cycles = 8;
                  }});

  // A retry held in OFF is dropped when the rail leaves OFF, and the startup attempt starts afresh
  list.push_back({"held_retry_leave_off", 400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int line = 3;
                    power_on(ctx);
                    RingFaults& faults = bench.ring(line).faults;
                    faults.stuck = true;
                    faults.stuck_at_ps = bench.now_ps();
                    faults.stuck_until_ps = kNeverPs;
                    bench.cal_ctrl(1u << line);
                    progress(ctx, "CAL_CTRL start on line 3 with the rail off and its ring stopped");
                    wait_for(ctx, [&] { return ctx.model.retry_held(line); }, 4000, "held retry of line 3 in OFF");
                    ctx.expect.score((bench.out().waiting >> line & 1u) && !(bench.out().busy >> line & 1u),
                                     "held retry of line 3 not shown as waiting");
                    bench.run_cycles(200);
                    ctx.expect.score(ctx.model.retry_held(line), "retry of line 3 not held in OFF");

                    // Enable the rail with the retry held and the ring running again
                    faults.stuck_until_ps = bench.now_ps();
                    const size_t before = finished(ctx, line);
                    bench.rail(kRailCalibrate);
                    bench.run_cycles(2);
                    ctx.expect.score(!ctx.model.retry_held(line) && !(bench.out().waiting >> line & 1u),
                                     "held retry of line 3 not dropped as the rail left OFF");
                    progress(ctx, "rail to CALIBRATE with the retry of line 3 held");
                    wait_for(ctx, [&] { return (bench.out().busy >> line & 1u) != 0; }, 8, "startup attempt of line 3");
                    ctx.expect.score(bench.out().table[line].retries == 0, "startup attempt kept the old retry count");
                    wait_for(ctx, [&] { return bench.out().all_done; }, kStartupBudget, "end of startup calibration");
                    const TableEntry& entry = bench.out().table[line];
                    ctx.expect.score(entry.passed && entry.retries == 0 && finished(ctx, line) == before + 1,
                                     format("line 3 after startup: passed %lld retries %lld", entry.passed, entry.retries));
                  }});
  list.push_back({"cal_ctrl_rail_on", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int coarse = 5;
                    bench.ring(coarse).faults.stuck = true;
                    bench.ring(coarse).faults.stuck_until_ps = 60 * kPsPerUs;
                    reach_regulation(ctx);
                    bench.run_cycles(20 * kCyclesPerUs);
                    ctx.expect.score(!(bench.in.fine_mode >> coarse & 1u), "phase 5 in fine mode after giving up");
                    const size_t before = ctx.model.results_of(0).size();
                    bench.cal_ctrl(0x0FF);
                    progress(ctx, "CAL_CTRL start on phases 0 to 7 with the rail regulating");
                    bench.run_cycles(8);
                    ctx.expect.score(bench.out().skipped == (0xFFu & ~(1u << coarse)),
                                     format("CAL_STATUS.SKIPPED 0x%llx, expected the fine-mode phases",
                                            bench.out().skipped));
                    ctx.expect.score(bench.out().busy == (1u << coarse),
                                     format("CAL_STATUS.BUSY 0x%llx, expected the coarse-only phase", bench.out().busy));
                    wait_for(ctx, [&] { return bench.out().busy == 0; }, kStartupBudget, "end of the attempt");
                    bench.run_cycles(400);
                    expect_pass(ctx, 1u << coarse, "coarse-only phase");
                    ctx.expect.score(ctx.model.results_of(0).size() == before, "a skipped phase ran");
                    ctx.expect.score(bench.in.fine_mode >> coarse & 1u, "phase 5 not back in fine mode");
                  }});

  // Ring at the crossing's limit
  list.push_back({"crossing_limit", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    bench.in.cfg.target = 4040;
                    bench.place_code(0, 32, 1.024e7 / 2500.3);
                    bench.place_code(1, 32, 1.024e7 / 2510.0);
                    bench.place_code(2, 32, 1.024e7 / 2450.0);
                    progress(ctx, "rings at 399.95, 398.4 and 408.2 MHz at code 32, TARGET 4040");
                    power_on(ctx);
                    const uint64_t from = bench.cycle();
                    bench.cal_ctrl(0x007);
                    wait_for(ctx, [&] { return bench.out().busy == 0x007; }, 4, "attempts");
                    expect_give_up(ctx, 2, kCauseRunaway, from, kHeldGiveUpBudget);
                    wait_for(ctx, [&] { return (bench.out().busy & 0x003) == 0; }, kStartupBudget, "end of the attempts");
                    bench.run_cycles(16);
                    expect_pass(ctx, 0x003, "rings at and below 400 MHz");
                  }});

  // Recovery attempt after a bad-pulse fallback, on a line that stopped for a moment
  list.push_back({"recover_transient", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 4;
                    reach_regulation(ctx);
                    bench.run_cycles(4000);
                    ctx.expect.score(bench.in.fine_mode >> phase & 1u, "phase 4 not in fine mode before the fallback");
                    bench.fallback(phase);
                    progress(ctx, "fallback of phase 4 to coarse-only with a recovery start");
                    wait_for(ctx, [&] { return bench.out().busy >> phase & 1u; }, 4, "recovery attempt");
                    const uint64_t pulses = bench.play(phase).pulses;
                    wait_for(ctx, [&] { return !(bench.out().busy >> phase & 1u); }, 200 * kCyclesPerUs,
                             "end of the recovery attempt");
                    bench.run_cycles(400);
                    expect_pass(ctx, 1u << phase, "recovered phase");
                    ctx.expect.score(bench.in.fine_mode >> phase & 1u, "phase 4 not back in fine mode");
                    ctx.expect.score(bench.play(phase).pulses > pulses + 100,
                                     "phase 4 stopped switching during its attempt");
                  }});
  list.push_back({"recover_stopped", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 1;
                    reach_regulation(ctx);
                    bench.run_cycles(4000);
                    bench.ring(phase).faults.stuck = true;
                    bench.ring(phase).faults.stuck_at_ps = bench.now_ps();
                    bench.fallback(phase);
                    progress(ctx, "line 1 stopped, fallback of phase 1 with a recovery start");
                    expect_give_up(ctx, phase, kCauseStopped, bench.cycle(), kHeldGiveUpBudget);
                    bench.run_cycles(2000);
                    ctx.expect.score(!(bench.in.fine_mode >> phase & 1u), "phase 1 in fine mode after giving up");
                    ctx.expect.score(!(bench.out().busy >> phase & 1u), "phase 1 still calibrating after giving up");
                  }});

  // A held retry kept through HICCUP_WAIT: the line runs again and the phase recovers
  list.push_back({"held_retry_hiccup", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 1;
                    reach_regulation(ctx);
                    bench.run_cycles(4000);
                    hold_first_retry(ctx, phase, 2 * kFrameCycles + 2200);
                    bench.rail(kRailHiccupWait);
                    progress(ctx, "rail to HICCUP_WAIT with the retry of line 1 held");
                    bench.run_cycles(400);
                    ctx.expect.score(ctx.model.retry_held(phase) && !(bench.out().aborted >> phase & 1u),
                                     "held retry of line 1 not kept at the hiccup");
                    bench.cal_ctrl(1u << phase);
                    progress(ctx, "CAL_CTRL start on line 1 in HICCUP_WAIT while its retry is held");
                    bench.run_cycles(400);
                    ctx.expect.score(!(bench.out().busy >> phase & 1u) && ctx.model.retry_held(phase),
                                     "CAL_CTRL start took effect on line 1 while its retry was held");
                    bench.shed(phase);
                    bench.run_cycles(200);
                    bench.add(phase);
                    progress(ctx, "phase 1 taken out and added back in HICCUP_WAIT while its retry is held");
                    bench.run_cycles(200);
                    ctx.expect.score(!(bench.out().busy >> phase & 1u) && ctx.model.retry_held(phase),
                                     "take-out or add took effect on line 1 while its retry was held");

                    // First retry in HICCUP_WAIT fails, and the second runs across the restart
                    wait_for(ctx, [&] { return bench.out().busy >> phase & 1u; }, 2 * kFrameCycles + 16,
                             "held retry of line 1 in HICCUP_WAIT");
                    ctx.expect.score(bench.in.rail_state == kRailHiccupWait, "first retry did not start in HICCUP_WAIT");
                    wait_for(ctx, [&] { return ctx.model.retry_held(phase); }, kFrameCycles,
                             "second held retry of line 1");
                    progress(ctx, "first retry failed in HICCUP_WAIT, the second held");
                    wait_for(ctx, [&] { return bench.out().busy >> phase & 1u; }, 2 * kFrameCycles + 16,
                             "second retry of line 1");
                    bench.run_cycles(kFrameCycles);
                    regulate(ctx);
                    progress(ctx, "rail restarted with the second retry of line 1 running");
                    wait_for(ctx, [&] { return !(bench.out().busy >> phase & 1u); }, 200 * kCyclesPerUs,
                             "end of the second retry");
                    bench.run_cycles(400);
                    expect_pass(ctx, 1u << phase, "line 1 after the hiccup");
                    ctx.expect.score(bench.out().table[phase].retries == 2,
                                     format("retry count %lld after the hiccup, expected 2 carried through it",
                                            bench.out().table[phase].retries));
                    bench.run_cycles(4000);
                    ctx.expect.score(bench.in.fine_mode >> phase & 1u, "phase 1 not in fine mode after its pass");
                  }});

  // A held retry kept through FAULT_OFF on a line stopped for good, and one answered at the entry
  list.push_back({"held_retry_fault_off", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 1;
                    reach_regulation(ctx);
                    bench.run_cycles(4000);
                    const uint64_t from = bench.cycle();
                    hold_first_retry(ctx, phase, kNeverPs);
                    bench.rail(kRailFaultOff);
                    progress(ctx, "rail to FAULT_OFF with the retry of line 1 held");
                    expect_give_up(ctx, phase, kCauseStopped, from, kHeldGiveUpBudget);
                    ctx.expect.score(bench.in.rail_state == kRailFaultOff, "rail left FAULT_OFF before the give-up");
                    ctx.expect.score(!(bench.in.fine_mode >> phase & 1u), "phase 1 in fine mode after giving up");

                    // A retry answered in the cycle that the rail enters FAULT_OFF is held too
                    regulate(ctx);
                    bench.run_cycles(4000);
                    const int other = 3;
                    retry_meets_rail(ctx, other, kRailFaultOff);
                    bench.run_cycles(2);
                    ctx.expect.score(ctx.model.retry_held(other) && !bench.out().table[other].gave_up,
                                     "retry answered at the FAULT_OFF entry not held");
                    wait_for(ctx, [&] { return bench.out().busy >> other & 1u; }, 2 * kFrameCycles + 16,
                             "held retry of line 3 in FAULT_OFF");
                    wait_for(ctx, [&] { return ctx.model.retry_held(other); }, kFrameCycles,
                             "second held retry of line 3 in FAULT_OFF");
                    ctx.expect.score(bench.out().table[other].retries == 1,
                                     format("line 3 retry count %lld, expected 1", bench.out().table[other].retries));
                  }});

  // A held retry dropped when the rail enters OFF, from HICCUP_WAIT and at the answer
  list.push_back({"held_retry_drop_off", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 1;
                    reach_regulation(ctx);
                    bench.run_cycles(4000);
                    hold_first_retry(ctx, phase, kNeverPs);
                    bench.rail(kRailHiccupWait);
                    progress(ctx, "rail to HICCUP_WAIT with the retry of line 1 held");
                    bench.run_cycles(200);
                    ctx.expect.score(ctx.model.retry_held(phase), "held retry of line 1 not kept at the hiccup");
                    expect_drop(ctx, phase, kRailOff, "OFF from HICCUP_WAIT");

                    // A retry answered in the cycle that the rail enters OFF is dropped too
                    start_rail(ctx);
                    regulate(ctx);
                    bench.run_cycles(4000);
                    const int other = 3;
                    const size_t before = finished(ctx, other);
                    retry_meets_rail(ctx, other, kRailOff);
                    bench.run_cycles(2);
                    ctx.expect.score(!ctx.model.retry_held(other), "retry answered at the OFF entry not dropped");
                    bench.run_until([&] { return (bench.out().busy >> other & 1u) != 0; }, 3 * kFrameCycles);
                    ctx.expect.score(!(bench.out().busy >> other & 1u) && finished(ctx, other) == before + 1 &&
                                         !bench.out().table[other].gave_up,
                                     "retry answered at the OFF entry started, or the line gave up");
                  }});

  // A reset with a retry held in HICCUP_WAIT leaves nothing behind
  list.push_back({"held_retry_reset", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 1;
                    reach_regulation(ctx);
                    bench.run_cycles(4000);
                    hold_first_retry(ctx, phase, kNeverPs);
                    bench.rail(kRailHiccupWait);
                    bench.run_cycles(200);
                    power_on(ctx);
                    progress(ctx, "reset with the retry of line 1 held in HICCUP_WAIT");
                    bool started = false;
                    bench.run_until([&] { return started = started || bench.out().busy != 0; }, 3 * kFrameCycles);
                    ctx.expect.score(!started && !ctx.model.retry_held(phase) && bench.out().table[phase].retries == 0 &&
                                         !bench.out().table[phase].gave_up,
                                     "attempt, held retry or retry count left after the reset");
                    start_rail(ctx);
                    regulate(ctx);
                    bench.run_cycles(4000);
                  }});

  // A held retry dropped by a latch, and the retry count after it
  list.push_back({"held_retry_drop", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 1;
                    reach_regulation(ctx);
                    bench.run_cycles(4000);
                    hold_first_retry(ctx, phase, kNeverPs);
                    bench.run_cycles(1000);
                    bench.cal_ctrl(1u << phase);
                    progress(ctx, "CAL_CTRL start on line 1 while its retry is held");
                    bench.run_cycles(400);
                    ctx.expect.score(!(bench.out().busy >> phase & 1u) && ctx.model.retry_held(phase),
                                     "CAL_CTRL start took effect on line 1 while its retry was held");
                    expect_drop(ctx, phase, kRailLatched, "LATCHED");

                    // Start the line again: its retry is answered in LATCHED and dropped
                    const size_t before = finished(ctx, phase);
                    bench.cal_ctrl(1u << phase);
                    progress(ctx, "CAL_CTRL start on line 1 with the rail in LATCHED");
                    wait_for(ctx, [&] { return finished(ctx, phase) == before + 1; }, 4000,
                             "failed attempt of line 1 in LATCHED");
                    bool started = false;
                    bench.run_until([&] { return started = started || (bench.out().busy >> phase & 1u); },
                                    3 * kFrameCycles);
                    const TableEntry& entry = bench.out().table[phase];
                    ctx.expect.score(!started && finished(ctx, phase) == before + 1 && !ctx.model.retry_held(phase) &&
                                         !entry.gave_up && entry.retries == 0 && entry.cause == kCauseStopped,
                                     format("retry answered in LATCHED started or was held: retries %lld gave_up %lld",
                                            entry.retries, entry.gave_up));
                    ctx.expect.score(!(bench.out().waiting >> phase & 1u), "line 1 still waiting after the drop");
                  }});

  // Recalibration of a phase taken out, then its return
  list.push_back({"recal_strobe", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 7;
                    reach_regulation(ctx);
                    bench.run_cycles(2000);
                    const size_t before = ctx.model.results_of(phase).size();
                    bench.shed(phase);
                    progress(ctx, "phase 7 taken out");
                    wait_for(ctx, [&] { return bench.in.recal >> phase & 1u; }, 200, "recalibration strobe");
                    wait_for(ctx, [&] { return bench.out().busy >> phase & 1u; }, 8, "recalibration attempt");
                    wait_for(ctx, [&] { return ctx.model.results_of(phase).size() > before; }, 200 * kCyclesPerUs,
                             "end of the recalibration");
                    expect_pass(ctx, 1u << phase, "recalibrated phase");
                    bench.add(phase);
                    wait_for(ctx, [&] { return bench.in.active >> phase & 1u; }, 64, "return to rotation");
                    bench.run_cycles(4000);
                    ctx.expect.score(bench.in.fine_mode >> phase & 1u, "phase 7 returned out of fine mode");
                  }});

  // Return during the recalibration of a fine-mode phase aborts it
  list.push_back({"add_abort_fine", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 6;
                    reach_regulation(ctx);
                    bench.run_cycles(2000);
                    const int good = bench.out().trim[phase];
                    bench.shed(phase);
                    wait_for(ctx, [&] { return bench.out().busy >> phase & 1u; }, 600, "recalibration attempt");
                    wait_for(ctx, [&] { return ctx.model.attempt_first_window(phase) != kNoWindow; }, 30000,
                             "SAR windows");
                    const int64_t middle = ctx.model.window_start(ctx.model.attempt_first_window(phase) + 2) + 1000;
                    bench.run_until([&] { return static_cast<int64_t>(bench.cycle()) >= middle; }, 20000);
                    const size_t before = ctx.model.results_of(phase).size();
                    bench.add(phase);
                    progress(ctx, "phase 6 added back in SAR window 3");
                    wait_for(ctx, [&] { return ctx.model.results_of(phase).size() > before; }, 16, "abort");
                    const Result abort = last_result(ctx, phase);
                    ctx.expect.score(abort.aborted, format("phase 6 ended with cause %lld, not an abort", abort.cause));
                    bench.run_cycles(64);
                    ctx.expect.score(!(bench.out().ring_en >> phase & 1u) && !(bench.out().busy >> phase & 1u),
                                     "ring on or attempt running after the abort");
                    ctx.expect.score(bench.out().trim[phase] == good,
                                     format("trim %lld after the abort, last good %lld", bench.out().trim[phase], good));
                    ctx.expect.score(ctx.model.results_of(phase).size() == before + 1, "abort raised a result");
                    wait_for(ctx, [&] { return bench.in.active >> phase & 1u; }, 200, "return to rotation");
                    ctx.expect.score(bench.in.fine_mode >> phase & 1u, "phase 6 returned out of fine mode");
                  }});

  // Return of a fine-mode phase in the cycles around its attempt's launch and first code
  list.push_back({"add_at_first_code", 1600000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 4;
                    bench.place_code(phase, 37, bench.in.cfg.target + 4);
                    reach_regulation(ctx);
                    bench.run_cycles(2000);
                    const int good = bench.out().trim[phase];
                    ctx.expect.score(good != 32 && (bench.in.fine_mode >> phase & 1u),
                                     format("phase 4 at trim %lld, fine mode %lld, before the take-out", good,
                                            bench.in.fine_mode >> phase & 1u));

                    // Add the phase back 0 to 6 cycles after its recalibration strobe
                    for (int delay = 0; delay <= 6; ++delay) {
                      bench.shed(phase);
                      wait_for(ctx, [&] { return bench.in.recal >> phase & 1u; }, 600, "recalibration strobe");
                      bench.run_cycles(static_cast<uint64_t>(delay));
                      bench.add(phase);
                      progress(ctx, format("phase 4 added back %lld cycles after its recalibration strobe, busy %lld "
                                           "trim %lld ring %lld",
                                           delay, bench.out().busy >> phase & 1u, bench.out().trim[phase],
                                           bench.out().ring_en >> phase & 1u));
                      wait_for(ctx, [&] { return bench.in.active >> phase & 1u; }, 400, "return to rotation");

                      // Check every cycle in rotation in fine mode against the last good trim
                      int wrong = 0;
                      int seen = good;
                      for (int cycle = 0; cycle < 4000; ++cycle) {
                        bench.step();
                        const bool rotation = bench.in.active >> phase & 1u;
                        const bool fine = bench.in.fine_mode >> phase & 1u;
                        if (rotation && fine && bench.out().trim[phase] != good) {
                          if (wrong == 0) seen = bench.out().trim[phase];
                          ++wrong;
                        }
                      }
                      ctx.expect.score(wrong == 0,
                                       format("delay %lld: %lld cycles in rotation in fine mode at trim %lld, last good "
                                              "%lld",
                                              delay, wrong, seen, good));
                      ctx.expect.score(bench.in.fine_mode >> phase & 1u,
                                       format("delay %lld: phase 4 returned out of fine mode", delay));
                      ctx.expect.score(!(bench.out().busy >> phase & 1u) && bench.play(phase).pulses > 0,
                                       format("delay %lld: attempt still running or no pulse after the return", delay));
                    }
                  }});

  // CAL_CTRL start on a phase out of rotation in the cycles around its return
  list.push_back({"add_at_command_start", 2400000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 4;
                    const uint32_t bit = 1u << phase;
                    bench.place_code(phase, 37, bench.in.cfg.target + 4);
                    reach_regulation(ctx);
                    bench.run_cycles(2000);
                    for (int lead = -2; lead <= 2; ++lead) {
                      // Take the phase out and let its recalibration pass
                      const size_t taken = ctx.model.results_of(phase).size();
                      bench.shed(phase);
                      wait_for(ctx, [&] { return ctx.model.results_of(phase).size() > taken; }, 200 * kCyclesPerUs,
                               "end of the recalibration");
                      bench.run_cycles(200);
                      ctx.expect.score((bench.in.fine_mode & bit) && !(bench.in.active & bit),
                                       "phase 4 not out of rotation in fine mode after its recalibration");

                      // Start the line and add the phase back, lead cycles apart
                      const size_t before = ctx.model.results_of(phase).size();
                      uint64_t add_cycle = 0;
                      uint64_t command_cycle = 0;
                      auto note = [&] {
                        if (!add_cycle && (bench.in.add & bit)) add_cycle = bench.cycle();
                        if (!command_cycle && bench.in.cal_start && (bench.in.cal_mask & bit)) {
                          command_cycle = bench.cycle();
                        }
                      };
                      if (lead < 0) bench.cal_ctrl(bit);
                      for (int step = 0; step < std::abs(lead); ++step) {
                        bench.step();
                        note();
                      }
                      if (lead < 0) {
                        bench.add(phase);
                      } else {
                        bench.add(phase);
                        if (lead == 0) bench.cal_ctrl(bit);
                      }
                      for (int step = 0; step < 8; ++step) {
                        if (lead > 0 && step == lead - 1) bench.cal_ctrl(bit);
                        bench.step();
                        note();
                      }
                      progress(ctx, format("lead %lld: add strobe in cycle %lld, command in cycle %lld", lead,
                                           (long long)add_cycle, (long long)command_cycle));

                      // An attempt calibrating at the add strobe is aborted, a later one runs to its result
                      // unless the command skips the phase back in rotation
                      wait_for(ctx, [&] { return (bench.in.active & bit) != 0; }, 200 * kCyclesPerUs,
                               "return to rotation");
                      const uint64_t back = bench.cycle();
                      const auto results = ctx.model.results_of(phase);
                      const bool ran = results.size() > before;
                      const bool aborted = ran && results.back().aborted;
                      if (command_cycle < add_cycle) {
                        ctx.expect.score(!ran || aborted, format("lead %lld: attempt launched by the add strobe "
                                                                 "was not aborted",
                                                                 lead));
                        ctx.expect.score(back <= add_cycle + 64,
                                         format("lead %lld: return %lld cycles after the add strobe", lead,
                                                (long long)(back - add_cycle)));
                      } else {
                        const bool skipped = (bench.out().skipped & bit) != 0;
                        ctx.expect.score(ran ? !aborted && results.back().cycle < back : skipped,
                                         format("lead %lld: attempt from the add strobe on aborted, ended after "
                                                "the return or neither ran nor was skipped",
                                                lead));
                      }

                      // Every cycle in rotation in fine mode carries the code of the table
                      int wrong = 0;
                      for (int cycle = 0; cycle < 4000; ++cycle) {
                        bench.step();
                        if ((bench.in.active & bit) && (bench.in.fine_mode & bit) &&
                            bench.out().trim[phase] != bench.out().table[phase].code) {
                          ++wrong;
                        }
                      }
                      ctx.expect.score(wrong == 0, format("lead %lld: %lld cycles in rotation in fine mode off the "
                                                          "table code",
                                                          lead, wrong));
                    }
                  }});

  // A fine pulse cut by the stage disable frees its line for the startup attempt
  list.push_back({"cut_fine_pulse", 1600000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 2;
                    bench.place_code(phase, 37, bench.in.cfg.target + 4);
                    reach_regulation(ctx);
                    for (int command = 0; command <= 1; ++command) {
                      bench.run_cycles(2000);
                      ctx.expect.score((bench.in.fine_mode >> phase & 1u) && bench.out().trim[phase] != 32,
                                       format("phase 2 at trim %lld, fine mode %lld, before the cut",
                                              bench.out().trim[phase], bench.in.fine_mode >> phase & 1u));
                      wait_for(ctx, [&] { return bench.in.start >> phase & 1u; }, 2000, "start of phase 2");
                      bench.run_cycles(3);
                      ctx.expect.score(bench.in.busy >> phase & 1u, "no pulse of phase 2 in progress at the cut");
                      bench.rail(kRailOff);
                      bench.step();
                      if (command != 0) {
                        bench.cal_ctrl(0xFFu);
                        progress(ctx, "fine pulse of phase 2 cut by OFF, CAL_CTRL start on every phase with the rail "
                                      "off");
                      } else {
                        bench.rail(kRailCalibrate);
                        progress(ctx, "fine pulse of phase 2 cut by OFF, rail enabled again at once");
                      }

                      // Every attempt asks for code 32 first, which the line takes within two cycles
                      std::array<int, kLines> waited{};
                      std::array<int, kLines> longest{};
                      for (int cycle = 0; cycle < 80; ++cycle) {
                        bench.step();
                        for (int line = 0; line < kPhases; ++line) {
                          const bool waiting = (bench.out().busy >> line & 1u) && bench.out().trim[line] != 32 &&
                                               !(bench.out().ring_en >> line & 1u);
                          waited[line] = waiting ? waited[line] + 1 : 0;
                          longest[line] = std::max(longest[line], waited[line]);
                        }
                      }
                      for (int line = 0; line < kPhases; ++line) {
                        ctx.expect.score(longest[line] <= 2,
                                         format("line %lld waited %lld cycles for code 32 of its attempt", line,
                                                longest[line]));
                      }
                      if (command != 0) {
                        wait_for(ctx, [&] { return bench.out().busy == 0; }, kStartupBudget, "end of the attempts");
                        bench.rail(kRailCalibrate);
                      }
                      wait_for(ctx, [&] { return bench.out().all_done; }, kStartupBudget,
                               "end of startup calibration");
                      expect_pass(ctx, 0xFFu, "after the cut");
                      regulate(ctx);
                    }
                  }});

  // Return during a coarse-only phase's retry lets the attempt go on
  list.push_back({"add_continue_coarse", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 5;
                    power_on(ctx);
                    bench.rail(kRailCalibrate);
                    ctx.expect.score(glitch_verify(ctx, phase, 1, 10), "verify window of phase 5 not placed");
                    wait_for(ctx, [&] { return bench.out().all_done; }, kStartupBudget, "end of startup calibration");
                    regulate(ctx);
                    wait_for(ctx, [&] { return bench.out().busy >> phase & 1u; }, 2 * kFrameCycles + 400,
                             "retry of phase 5");
                    ctx.expect.score(ctx.model.results_of(phase).size() == 1 && (bench.out().busy >> phase & 1u),
                                     "phase 5 not in its retry after one failed attempt");
                    bench.run_cycles(6000);
                    bench.shed(phase);
                    bench.run_cycles(600);
                    bench.add(phase);
                    progress(ctx, "coarse-only phase 5 taken out and added back during its retry");
                    bench.run_cycles(16);
                    ctx.expect.score(bench.in.active >> phase & 1u, "coarse-only phase 5 not back at once");
                    wait_for(ctx, [&] { return !(bench.out().busy >> phase & 1u); }, 200 * kCyclesPerUs,
                             "end of the retry");
                    bench.run_cycles(16);
                    const auto results = ctx.model.results_of(phase);
                    ctx.expect.score(results.size() == 2 && !results.back().aborted && results.back().cause == 0,
                                     format("phase 5: %lld results, the last aborted %lld cause %lld",
                                            (long long)results.size(), results.back().aborted, results.back().cause));
                    ctx.expect.score(bench.out().table[phase].retries == 1,
                                     format("retry count %lld after the return, expected 1 carried over",
                                            bench.out().table[phase].retries));
                    bench.run_cycles(4000);
                    ctx.expect.score(bench.in.fine_mode >> phase & 1u, "phase 5 not in fine mode after its pass");
                  }});

  // Deltas for a phase out of rotation with a passed trim
  list.push_back({"deltas_out_of_rotation", 800000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    const int phase = 3;
                    reach_regulation(ctx);
                    bench.run_cycles(2000);
                    const size_t before = ctx.model.results_of(phase).size();
                    bench.shed(phase);
                    wait_for(ctx, [&] { return ctx.model.results_of(phase).size() > before; }, 200 * kCyclesPerUs,
                             "end of the recalibration");
                    expect_pass(ctx, 1u << phase, "recalibrated phase");
                    const int passed = bench.out().trim[phase];
                    const uint64_t now = bench.now_ps();
                    bench.temp.points = {{now, 25.0}, {now + 500 * kPsPerUs, 75.0}};
                    progress(ctx, "phase 3 out of rotation, temperature 25 C to 75 C over 500 us");
                    const size_t steps = ctx.model.steps().size();
                    bench.run_cycles(550 * kCyclesPerUs);
                    int net = 0;
                    for (size_t index = steps; index < ctx.model.steps().size(); ++index) {
                      net += ctx.model.steps()[index].direction;
                    }
                    ctx.expect.score(net != 0, "no replica step while phase 3 was out");
                    ctx.expect.score(bench.out().trim[phase] == passed + net,
                                     format("phase 3 trim %lld, passed at %lld with %lld deltas since",
                                            bench.out().trim[phase], passed, net));
                    bench.add(phase);
                    wait_for(ctx, [&] { return bench.in.active >> phase & 1u; }, 200, "return to rotation");
                    bench.run_cycles(4000);
                  }});

  // Random take-outs, returns, fallbacks, commands and short line stops under a ramp
  list.push_back({"random_events", 1200000, 0.35, [](Context& ctx) {
                    CalBench& bench = ctx.bench;
                    std::mt19937_64 random(ctx.seed * 1009 + 17);
                    reach_regulation(ctx);
                    const uint64_t now = bench.now_ps();
                    bench.temp.points = {{now, 25.0}, {now + 1200 * kPsPerUs, 85.0}};
                    progress(ctx, "random events for 1.2 ms, temperature 25 C to 85 C");
                    std::uniform_int_distribution<int> gap(8 * kCyclesPerUs, 40 * kCyclesPerUs);
                    std::uniform_int_distribution<int> pick(0, kPhases - 1);
                    std::uniform_int_distribution<int> kind(0, 5);
                    int counts[6] = {0, 0, 0, 0, 0, 0};
                    const uint64_t end = bench.cycle() + 1200 * kCyclesPerUs;
                    while (bench.cycle() < end) {
                      bench.run_cycles(static_cast<uint64_t>(gap(random)));
                      const int phase = pick(random);
                      const int what = kind(random);
                      ++counts[what];
                      switch (what) {
                        case 0:
                        case 1: {
                          int out = 0;
                          for (int other = 0; other < kPhases; ++other) out += bench.play(other).marked ? 1 : 0;
                          if (out < 3) bench.shed(phase);
                          break;
                        }
                        case 2:
                          bench.add(phase);
                          break;
                        case 3:
                          if (bench.in.fine_mode >> phase & 1u) bench.fallback(phase);
                          break;
                        case 4:
                          bench.cal_ctrl(1u << phase | (random() & 1u ? 1u << kReplica : 0u));
                          break;
                        default: {
                          // The model knows one stop per line, so stops on a line lie an attempt apart
                          RingFaults& faults = bench.ring(phase).faults;
                          if (faults.stuck && bench.now_ps() < faults.stuck_at_ps + 150 * kPsPerUs) break;
                          faults.stuck = true;
                          faults.stuck_at_ps = bench.now_ps() + 1000;
                          faults.stuck_until_ps = bench.now_ps() + 400000;
                          break;
                        }
                      }
                    }
                    progress(ctx, format("%lld take-outs, %lld returns, %lld fallbacks, %lld commands",
                                         counts[0] + counts[1], counts[2], counts[3], counts[4]) +
                                      format(", %lld line stops", counts[5]));

                    // Bring every phase back and let the attempts end
                    for (int phase = 0; phase < kPhases; ++phase) bench.add(phase);
                    wait_for(ctx, [&] { return bench.out().busy == 0; }, 300 * kCyclesPerUs, "end of every attempt");
                    bench.run_cycles(20 * kCyclesPerUs);
                    ctx.expect.score(bench.in.active == 0xFFu, format("phases in rotation 0x%llx at the end",
                                                                      bench.in.active));
                  }});

  return list;
}

}  // namespace

const std::vector<Case>& cases() {
  static const std::vector<Case> list = build_cases();
  return list;
}

}  // namespace mrt::tb
