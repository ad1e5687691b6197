#!/usr/bin/env bash
# Build the workload programs, run them under QEMU and write their images and branch traces
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
programs=$root/dv/tests/cases/programs
traces=$root/dv/tests/cases/traces
build=$root/build/traces

cc=${RISCV_CC:-riscv64-unknown-elf-gcc}
qemu=${QEMU:-qemu-riscv64}
flags=(-march=rv64gc -mabi=lp64d -static -nostdlib -ffreestanding -fno-builtin
       -fno-tree-loop-distribute-patterns -Wall -Wextra -L "$programs")

# name source options
workloads=(
    "quicksort  quicksort.c -O2"
    "crc32      crc32.c     -Os"
    "matmul     matmul.c    -O2"
    "listwalk   listwalk.c  -Os"
    "interp     interp.c    -O2"
    "ackermann  ackermann.c -O2"
    "fnptr      fnptr.c     -Os"
    "sieve      sieve.c     -O2"
    "strsearch  strsearch.c -Os"
    "bstree     bstree.c    -O2"
    "heapsort   heapsort.c  -O2"
    "hashprobe  hashprobe.c -O2"
    "lzpack     lzpack.c    -O2"
    "editdist   editdist.c  -O2"
    "period4    period.S    -DPERIOD=4"
    "period20   period.S    -DPERIOD=20"
    "period100  period.S    -DPERIOD=100"
    "period500  period.S    -DPERIOD=500"
    "pair       pair.S"
    "calls      calls.S"
    "vdispatch  vdispatch.c -O2"
    "threaded   threaded.c  -O2 -fno-crossjumping"
    "callbacks  callbacks.c -O2"
    "farcall    farcall.c   -O2 -T farcall.ld"
    "indhist11  indhist.S   -DHIST=11"
    "indhist25  indhist.S   -DHIST=25"
    "indhist57  indhist.S   -DHIST=57"
    "indhist127 indhist.S   -DHIST=127"
    "indhist285 indhist.S   -DHIST=285"
)

# Replay the committed traces only, without the cross compiler or QEMU
if [ "${1:-}" = "--check" ]; then
    for entry in "${workloads[@]}"; do
        read -r name _ <<< "$entry"
        python3 "$root/dv/scripts/mktrace.py" --check-only --out "$traces/$name"
    done
    exit 0
fi

for tool in "$cc" "$qemu" python3; do
    command -v "$tool" > /dev/null || { echo "build_traces: $tool not found" >&2; exit 1; }
done

rm -rf "$build"
mkdir -p "$build" "$traces"

for entry in "${workloads[@]}"; do
    read -r name source options <<< "$entry"
    elf=$build/$name.elf
    log=$build/$name.log

    # link.ld unless the options name a script of their own, which ld finds through -L
    script=(-T link.ld)
    [[ " $options " == *" -T "* ]] && script=()

    # shellcheck disable=SC2086
    "$cc" "${flags[@]}" "${script[@]}" $options -o "$elf" "$programs/start.S" "$programs/$source"

    # A non-zero exit means the program failed its own result check
    status=0
    "$qemu" -one-insn-per-tb -d exec,nochain -D "$log" "$elf" || status=$?
    if [ "$status" -ne 0 ]; then
        echo "build_traces: $name exited with status $status" >&2
        exit 1
    fi

    python3 "$root/dv/scripts/mktrace.py" --elf "$elf" --log "$log" --source "$source" \
        --out "$traces/$name"
    rm -f "$log"
done

du -sh "$traces"
