#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "top_bench.h"

using namespace prs_tb;

int main(int argc, char **argv) {
  std::string name;
  uint64_t seed = 1;
  bool full = false;
  for (int k = 1; k < argc; ++k) {
    if (!std::strcmp(argv[k], "--case") && k + 1 < argc)
      name = argv[++k];
    else if (!std::strcmp(argv[k], "--seed") && k + 1 < argc)
      seed = std::strtoull(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--full"))
      full = true;
    else if (!std::strcmp(argv[k], "--opt") && k + 1 < argc) {
      const std::string option = argv[++k];
      const size_t equal = option.find('=');
      if (equal != std::string::npos) case_options()[option.substr(0, equal)] = option.substr(equal + 1);
    }
  }
  const CaseInfo *info = nullptr;
  for (const CaseInfo &c : case_table())
    if (name == c.name) info = &c;
  if (!info) {
    std::printf("unknown case '%s'; cases:", name.c_str());
    for (const CaseInfo &c : case_table()) std::printf(" %s", c.name);
    std::printf("\n0 passed, 1 failed\n");
    return 1;
  }

  std::printf("case %s, seed %llu\n", info->name, (unsigned long long)seed);
  Env env(seed);
  env.watchdog_cycles = info->watchdog;
  // every case runs with memory backpressure and reordering unless it sets its own memory
  env.axi.cfg.ready_stall = case_option("ready_stall_pct", 10) / 100.0;
  env.axi.cfg.valid_stall = case_option("valid_stall_pct", 10) / 100.0;
  Bench bench(env, info->layout);
  bench.full = full;
  info->run(bench);
  env.finalize();
  return env.finish(info->name);
}
