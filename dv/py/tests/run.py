"""Run one self-test module of the model and print the result line."""

import os
import sys
import time
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def main(argv):
    if len(argv) != 2:
        print("usage: run.py NAME")
        print("TEST FAILED usage")
        return 2
    name = argv[1]
    start = time.time()
    try:
        suite = unittest.defaultTestLoader.loadTestsFromName(f"test_{name}")
    except Exception as error:  # an import failure is a failed test
        print(f"TEST FAILED cannot load test_{name}: {error}")
        return 1
    result = unittest.TextTestRunner(stream=sys.stdout, verbosity=2).run(suite)
    print(f"{result.testsRun} checks in {time.time() - start:.1f} s")
    if result.testsRun == 0:
        print("TEST FAILED no checks ran")
        return 1
    if result.wasSuccessful():
        print("TEST PASSED")
        return 0
    first = (result.failures + result.errors)[0][0]
    print(f"TEST FAILED {first.id()}")
    return 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
