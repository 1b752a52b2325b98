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

// Parses K/N of +shard=K/N, with K below N
bool parse_shard(const char* text, int& index, int& count) {
  char* end   = nullptr;
  long  first = strtol(text, &end, 10);
  if (end == text || *end != '/') return false;
  const char* rest   = end + 1;
  long        second = strtol(rest, &end, 10);
  if (end == rest || *end != '\0' || second < 1 || first < 0 || first >= second) return false;
  index = static_cast<int>(first);
  count = static_cast<int>(second);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::string tests       = "all";
  uint64_t    seed        = 1;
  bool        list        = false;
  int         shard_index = 0;
  int         shard_count = 1;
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
    } else if (!strncmp(arg, "+shard=", 7)) {
      if (!parse_shard(arg + 7, shard_index, shard_count)) {
        printf("bad +shard=%s, expected K/N with K below N\n", arg + 7);
        return 2;
      }
    }
  }

  std::vector<TestEntry> entries = test_registry();
  std::sort(entries.begin(), entries.end(),
            [](const TestEntry& a, const TestEntry& b) { return strcmp(a.name, b.name) < 0; });
  if (list) {
    for (const auto& entry : entries) printf("%s\n", entry.name);
    return 0;
  }

  // A shard runs every Nth selected test, so the shards of one list share
  // out its tests and each test keeps its seed
  int                      run   = 0;
  int                      index = 0;
  std::vector<std::string> failed;
  for (const auto& entry : entries) {
    if (!selected(tests, entry.name)) continue;
    if (index++ % shard_count != shard_index) continue;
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
    printf("no test matches +test=%s in shard %d/%d\n", tests.c_str(), shard_index, shard_count);
    return 2;
  }
  for (auto& hook : summary_hooks()) hook();
  printf("SUMMARY %d tests run, %zu failed, base seed %llu, shard %d/%d\n", run, failed.size(),
         static_cast<unsigned long long>(seed), shard_index, shard_count);
  for (const auto& name : failed) printf("  FAILED %s\n", name.c_str());
  return failed.empty() ? 0 : 1;
}
