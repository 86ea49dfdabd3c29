#!/usr/bin/env python3
# =============================================================================
# gen_regs_header.py : dumps the C register header for the testbench
# =============================================================================

import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True, help='dump file')
    args = parser.parse_args()

    folder = os.path.dirname(os.path.abspath(args.out))
    os.makedirs(folder, exist_ok=True)
    program = os.path.join(folder, 'regs_header_dump')

    # compile the header as C99 with warnings as errors
    compiler = os.environ.get('CC', 'cc')
    subprocess.run([compiler, '-std=c99', '-Wall', '-Wextra', '-Werror',
                    '-I', os.path.join(ROOT, 'sw'),
                    os.path.join(ROOT, 'dv/regs/regs_header_dump.c'), '-o', program],
                   check=True)

    dump = subprocess.run([program], check=True, capture_output=True, text=True).stdout
    with open(args.out, 'w') as handle:
        handle.write(dump)
    return 0


if __name__ == '__main__':
    sys.exit(main())
