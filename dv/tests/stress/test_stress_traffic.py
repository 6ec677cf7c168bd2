import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "traffic"))

import bench  # noqa: E402
from env.els_env import test_seed  # noqa: E402


# RESEEDING
# The traffic tests fix their seeds in code. Both constructors are wrapped before
# the tests are imported, so every test runs on a seed drawn from the run's seed.
def reseed(seed):
    return random.Random(f"stress-traffic:{seed}:{test_seed()}").randrange(1, 1 << 30)


_bench_init = bench.TrafficBench.__init__
_traffic_init = bench.RandomTraffic.__init__


def _bench_reseeded(self, dut, seed, **env_args):
    _bench_init(self, dut, reseed(seed), **env_args)
    dut._log.info("traffic bench seed %d from %d (run seed %d)", self.seed, seed, test_seed())


def _traffic_reseeded(self, owner, seed, *args, **kwargs):
    _traffic_init(self, owner, reseed(seed), *args, **kwargs)


bench.TrafficBench.__init__ = _bench_reseeded
bench.RandomTraffic.__init__ = _traffic_reseeded

# TESTS
from test_ports import *  # noqa: E402,F401,F403
from test_xip import *  # noqa: E402,F401,F403
from test_chain import *  # noqa: E402,F401,F403
from test_reset_traffic import *  # noqa: E402,F401,F403
from test_random import *  # noqa: E402,F401,F403
