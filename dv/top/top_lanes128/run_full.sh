#!/usr/bin/env bash
# product-size cases with the acceptance channels at 2^20 symbols per polarization; prints one PASS or FAIL line per case
set -u
cd "$(dirname "$0")/../../.." || exit 2
export LDS_LANES128_FULL=1
export TEST_TIMEOUT=${TEST_TIMEOUT:-5400}
exec dv/run_test.sh dv/top/top_lanes128 "${BUILD:-build}"
