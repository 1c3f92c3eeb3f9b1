#include <cstdlib>
#include <cstring>

#include "iny_scenario.h"

namespace {

void usage() {
  printf(
      "usage: iny_sim --scenario NAME [--seed N] [--host-lat-ns X] [--host-wr-lat-ns X]\n"
      "               [--host-go-with-pull F] [--snoop-rate F] [--cycles N] [--ports N] [--measure bw]\n"
      "               [--timeout-tick N] [--watchdog N] [--verbose N]\n"
      "               [--h2d-fault ACTION:CLASS[:cqid=N][:count=N][:delay=N]] [+verilator+rand+reset+2]\n"
      "  --h2d-fault drops (drop), delays (delay) or duplicates (dup) H2D messages of one class: an H2D Rsp\n"
      "  opcode, GO-I to GO-Err for one GO state, or Data. count=-1 catches every one. May be repeated.\n"
      "  --host-go-with-pull queues the GO of a split WrInv right behind its WritePull with chance F, and the\n"
      "  run then fails unless the two met on H2D Rsp lanes 0 and 1 in one cycle at least 500 * F times.\n");
  list_scenarios(stdout);
}

}  // namespace

int main(int argc, char **argv) {
  // line buffering keeps the log readable when a run is killed by its time limit
  setvbuf(stdout, nullptr, _IOLBF, 0);
  SimOptions options;
  for (int i = 1; i < argc; ++i) {
    const char *arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : nullptr;
    auto need = [&]() {
      if (!value) {
        fprintf(stderr, "iny_sim: %s needs a value\n", arg);
        exit(2);
      }
      ++i;
      return value;
    };
    if (!strcmp(arg, "--scenario")) {
      options.scenario = need();
    } else if (!strcmp(arg, "--seed")) {
      options.seed = strtoull(need(), nullptr, 0);
    } else if (!strcmp(arg, "--host-lat-ns")) {
      options.host_lat_ns = atof(need());
    } else if (!strcmp(arg, "--host-wr-lat-ns")) {
      options.host_wr_lat_ns = atof(need());
    } else if (!strcmp(arg, "--host-go-with-pull")) {
      options.host_go_with_pull = atof(need());
    } else if (!strcmp(arg, "--snoop-rate")) {
      options.snoop_rate = atof(need());
    } else if (!strcmp(arg, "--cycles")) {
      options.cycles = strtoull(need(), nullptr, 0);
    } else if (!strcmp(arg, "--ports")) {
      options.ports = atoi(need());
    } else if (!strcmp(arg, "--measure")) {
      const char *what = need();
      if (strcmp(what, "bw")) {
        fprintf(stderr, "iny_sim: --measure takes only bw\n");
        return 2;
      }
      options.measure_bw = true;
    } else if (!strcmp(arg, "--timeout-tick")) {
      options.timeout_tick = strtoll(need(), nullptr, 0);
    } else if (!strcmp(arg, "--watchdog")) {
      options.watchdog = strtoull(need(), nullptr, 0);
    } else if (!strcmp(arg, "--h2d-fault")) {
      HostFault fault;
      const char *text = need();
      if (!parse_host_fault(text, &fault)) {
        fprintf(stderr, "iny_sim: bad --h2d-fault %s\n", text);
        return 2;
      }
      host_fault_defaults().push_back(fault);
    } else if (!strcmp(arg, "--verbose")) {
      options.verbose = atoi(need());
    } else if (!strcmp(arg, "--help") || !strcmp(arg, "-h")) {
      usage();
      return 0;
    } else if (arg[0] == '+') {
      // plusargs go to Verilator
    } else {
      fprintf(stderr, "iny_sim: unknown argument %s\n", arg);
      usage();
      return 2;
    }
  }
  if (options.ports < 0 || options.ports > kPorts) {
    fprintf(stderr, "iny_sim: --ports must be 1 to 4\n");
    return 2;
  }
  if (options.host_go_with_pull < 0.0 || options.host_go_with_pull > 1.0) {
    fprintf(stderr, "iny_sim: --host-go-with-pull is a chance, 0 to 1\n");
    return 2;
  }
  if (options.snoop_rate > 1.0) {
    fprintf(stderr, "iny_sim: --snoop-rate is a chance per cycle, 0 to 1\n");
    return 2;
  }
  if (options.timeout_tick > 0xffffff) {
    fprintf(stderr, "iny_sim: --timeout-tick is at most 0xffffff\n");
    return 2;
  }
  g_trace = options.verbose >= 2;
  return run_scenario(options, argc, argv);
}
