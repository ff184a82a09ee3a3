#!/usr/bin/env python3
# ============================================================================
# summarize_tests.py : one table of every recorded test verdict
# ============================================================================
"""Print every verdict recorded by run_tests.py and list the known failures."""

import glob
import json
import os
import sys


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "build/test"
    files = sorted(glob.glob(os.path.join(folder, "*.json")))
    if not files:
        sys.exit(f"{folder}: no recorded test results")
    total = passed = known = 0
    for path in files:
        with open(path) as handle:
            for result in json.load(handle):
                total += 1
                if result["passed"]:
                    passed += 1
                elif result.get("known_failure"):
                    known += 1
                    print(f"known failure  {result['name']}: {result['verdict']}")
    print(f"tests: {total} run, {passed} passed, {known} known failures, {total - passed - known} failed")
    sys.exit(0 if passed + known == total else 1)


if __name__ == "__main__":
    main()
