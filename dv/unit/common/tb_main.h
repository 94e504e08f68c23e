// Unit testbench options and test runner
#pragma once

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cerrno>
#include <cinttypes>
#include <cstddef>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

namespace chj_tb {

// One run: +test=NAME, +seed=N and +cycles=N (the watchdog, default the test's own). Verilator's
// +verilator+ arguments go to the simulation context.
struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t cycles = 0;
};

inline bool plusarg(int argc, char** argv, const std::string& name, std::string& value) {
  std::string key = "+" + name + "=";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.compare(0, key.size(), key) == 0) {
      value = arg.substr(key.size());
      return true;
    }
  }
  return false;
}

// Read a number option, failing on text that is not a whole number
inline bool number_option(int argc, char** argv, const char* name, uint64_t& value) {
  std::string text;
  if (!plusarg(argc, argv, name, text)) return true;
  char* end = nullptr;
  errno = 0;
  unsigned long long parsed = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0' || errno != 0) {
    fprintf(stderr, "bad +%s=%s\n", name, text.c_str());
    return false;
  }
  value = parsed;
  return true;
}

inline bool parse_options(int argc, char** argv, Options& options) {
  plusarg(argc, argv, "test", options.test);
  return number_option(argc, argv, "seed", options.seed) && number_option(argc, argv, "cycles", options.cycles);
}

// Step a bench n cycles, stopping at its first failure
template <typename Bench>
bool run_cycles(Bench& bench, uint64_t n) {
  for (uint64_t i = 0; i < n; i++) {
    if (!bench.step()) return false;
  }
  return true;
}

// Run the named test of a unit's table. The bench is built from the context, test name and seed
// and has a cycle watchdog (max_cycles), a fail() that keeps the first failure, and failure text.
// run(bench, entry) runs the test, report(bench, entry, seed, ok) prints the unit's figures and
// returns the verdict with any end-of-test check, and dump(bench) prints the context of a failure.
template <typename Bench, typename Entry, std::size_t N, typename Run, typename Report, typename Dump>
int run_test(const char* unit, const Entry (&tests)[N], int argc, char** argv, Run run, Report report,
             Dump dump) {
  Options options;
  const Entry* entry = nullptr;
  bool parsed = parse_options(argc, argv, options);
  for (const auto& t : tests) {
    if (options.test == t.name) entry = &t;
  }
  if (!parsed || !entry) {
    fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+cycles=N]\ntests:", argv[0]);
    for (const auto& t : tests) fprintf(stderr, " %s", t.name);
    fprintf(stderr, "\n");
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get(), entry->name, options.seed);
  bench.max_cycles = options.cycles != 0 ? options.cycles : entry->max_cycles;
  printf("%s: starting %s, seed %" PRIu64 ", watchdog %" PRIu64 " cycles\n", unit, entry->name, options.seed,
         bench.max_cycles);

  bool ok = run(bench, *entry) && !bench.failed;
  if (context->gotError()) ok = bench.fail("assertion or simulation error");
#if VM_COVERAGE
  // Write the run's coverage where make coverage collects it
  if (const char* dir = std::getenv("CHJ_COVERAGE_DIR")) {
    context->coveragep()->write(std::string(dir) + "/" + unit + "_" + entry->name + "_" +
                                std::to_string(options.seed) + ".dat");
  }
#endif
  ok = report(bench, *entry, options.seed, ok);
  if (!ok) {
    printf("%s: FAIL %s\n", unit, bench.failure.c_str());
    dump(bench);
    return 1;
  }
  printf("%s: PASS %s\n", unit, entry->name);
  return 0;
}

}  // namespace chj_tb
