// ============================================================================
// tb_main.cpp : top-level test runner
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "harness.h"

namespace {

uint64_t name_hash(const std::string& text) {
  uint64_t hash = 1469598103934665603ull;
  for (unsigned char ch : text) hash = (hash ^ ch) * 1099511628211ull;
  return hash;
}

bool selected(const std::string& list, const std::string& name) {
  if (list == "all") return true;
  size_t start = 0;
  while (start <= list.size()) {
    size_t end = list.find(',', start);
    if (end == std::string::npos) end = list.size();
    if (list.compare(start, end - start, name) == 0) return true;
    start = end + 1;
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  std::string tests = "all";
  uint64_t    seed  = 1;
  bool        list  = false;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (!strncmp(arg, "+test=", 6)) {
      tests = arg + 6;
    } else if (!strncmp(arg, "+seed=", 6)) {
      seed = strtoull(arg + 6, nullptr, 0);
    } else if (!strncmp(arg, "+verilator+seed+", 16)) {
      seed = strtoull(arg + 16, nullptr, 0);
    } else if (!strcmp(arg, "+list")) {
      list = true;
    }
  }

  std::vector<TestEntry> entries = test_registry();
  std::sort(entries.begin(), entries.end(),
            [](const TestEntry& a, const TestEntry& b) { return strcmp(a.name, b.name) < 0; });
  if (list) {
    for (const auto& entry : entries) printf("%s\n", entry.name);
    return 0;
  }

  int                      run = 0;
  std::vector<std::string> failed;
  for (const auto& entry : entries) {
    if (!selected(tests, entry.name)) continue;
    ++run;
    uint64_t test_seed = (seed * 0x9E3779B97F4A7C15ull) ^ name_hash(entry.name);
    test_seed &= 0x7FFFFFFFull;
    int rc = 1;
    try {
      Harness harness(entry.name, test_seed);
      try {
        entry.fn(harness);
      } catch (const HarnessAbort& abort) {
        printf("[%s] stopped: %s\n", entry.name, abort.reason.c_str());
        if (harness.failures() == 0) harness.fail("stopped: %s", abort.reason.c_str());
      } catch (const std::exception& error) {
        harness.fail("exception: %s", error.what());
      }
      rc = harness.finish();
    } catch (const HarnessAbort& abort) {
      printf("TEST %-28s FAIL  %s\n", entry.name, abort.reason.c_str());
      rc = 1;
    } catch (const std::exception& error) {
      printf("TEST %-28s FAIL  exception: %s\n", entry.name, error.what());
      rc = 1;
    }
    if (rc != 0) failed.push_back(entry.name);
  }

  if (run == 0) {
    printf("no test matches +test=%s\n", tests.c_str());
    return 2;
  }
  for (auto& hook : summary_hooks()) hook();
  printf("SUMMARY %d tests run, %zu failed, base seed %llu\n", run, failed.size(),
         static_cast<unsigned long long>(seed));
  for (const auto& name : failed) printf("  FAILED %s\n", name.c_str());
  return failed.empty() ? 0 : 1;
}
