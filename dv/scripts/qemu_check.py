#!/usr/bin/env python3
"""Compare the reference model's commits with QEMU, one instruction at a time."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time

STATE_PC = re.compile(r"^ pc\s+([0-9a-f]+)")
STATE_REG = re.compile(r"x(\d+)/\w+\s+([0-9a-f]+)")
FETCH_FAULT = 1
TRAP = re.compile(r"riscv_cpu_do_interrupt: hart:\d+, async:(\d), cause:([0-9a-f]+), "
                  r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+)")


def run_model(model, hexfile, max_steps):
    result = subprocess.run([model, hexfile, "--max-steps", str(max_steps)],
                            capture_output=True, text=True)
    if result.returncode not in (0, 1):
        sys.stderr.write(result.stderr)
        raise RuntimeError(f"model run failed with exit code {result.returncode}")
    commits = []
    for line in result.stdout.splitlines():
        fields = line.split()
        commit = {
            "cycle": int(fields[0]),
            "pc": int(fields[1], 16),
            "instr": int(fields[2], 16),
            "rd": None if fields[3] == "--" else int(fields[3][1:]),
            "value": None if fields[4] == "--------" else int(fields[4], 16),
            "cause": None if fields[8] == "--" else int(fields[8], 16),
            "tval": None if fields[9] == "--------" else int(fields[9], 16),
            "flags": fields[10],
        }
        commits.append(commit)
    return commits, result.stderr.strip()


class QemuStream:
    """CPU states and traps from QEMU's per-instruction log, read as it runs."""

    def __init__(self, qemu, elf, timeout, cpu=None):
        self.deadline = time.monotonic() + timeout
        command = [qemu, "-M", "virt"] + (["-cpu", cpu] if cpu else []) + ["-bios", "none", "-nographic", "-monitor", "none",
                   "-serial", "none", "-kernel", elf,
                   "-accel", "tcg,one-insn-per-tb=on", "-d", "cpu,int,nochain",
                   "-D", "/dev/stdout"]
        self.process = subprocess.Popen(command, stdout=subprocess.PIPE,
                                        stderr=subprocess.PIPE, text=True,
                                        start_new_session=True)
        self.pending_traps = []

    def next_state(self):
        """Next (pc, registers, traps seen before it), or None when QEMU stops."""
        pc = None
        registers = {}
        traps = []
        for line in self.process.stdout:
            if time.monotonic() > self.deadline:
                raise TimeoutError("QEMU ran past the time limit")
            trap = TRAP.search(line)
            if trap:
                self.pending_traps.append((int(trap.group(1)), int(trap.group(2), 16),
                                           int(trap.group(3), 16), int(trap.group(4), 16)))
                continue
            match = STATE_PC.match(line)
            if match:
                pc = int(match.group(1), 16)
                registers = {}
                continue
            if pc is not None and " x" in line:
                for number, value in STATE_REG.findall(line):
                    registers[int(number)] = int(value, 16)
                if len(registers) == 32:
                    traps, self.pending_traps = self.pending_traps, []
                    return pc, registers, traps
        return None

    def stop(self):
        # QEMU spins on the final jump and may be blocked on a full pipe, so
        # it is killed outright rather than asked to stop.
        if self.process.poll() is None:
            os.killpg(self.process.pid, signal.SIGKILL)
        self.process.stdout.close()
        self.process.stderr.close()
        self.process.wait()


def compare(commits, stream, boot):
    """Returns (mismatches, compared commits, note)."""
    state = stream.next_state()
    while state is not None and state[0] != boot:
        state = stream.next_state()
    if state is None:
        return ["QEMU never reached the boot address"], 0, ""
    errors = []
    steered = False
    deferred = None
    for index, commit in enumerate(commits):
        pc, before, _ = state
        where = f"commit {index} pc {commit['pc']:08x}"

        # A fetch that faults is a commit of the model, while QEMU logs the
        # trap between two instructions, so it was read with the last one
        if commit["cause"] == FETCH_FAULT:
            if not deferred:
                errors.append(f"{where}: the model's fetch faults, QEMU's does not")
                return errors, index, ""
            if (deferred[0][1], deferred[0][2], deferred[0][3]) != \
                    (FETCH_FAULT, commit["pc"], commit["tval"]):
                errors.append(f"{where}: fetch fault tval {commit['tval']:08x}, QEMU cause "
                              f"{deferred[0][1]} epc {deferred[0][2]:08x} "
                              f"tval {deferred[0][3]:08x}")
                return errors, index + 1, ""
            deferred = None
            continue
        if pc != commit["pc"]:
            if steered:
                return errors, index, ("stopped where QEMU took another path at a transfer "
                                       "that depends on an implementation-specific value")
            errors.append(f"{where}: QEMU is at pc {pc:08x}")
            return errors, index, ""
        if "E" in commit["flags"]:
            return errors, index + 1, ""
        state = stream.next_state()
        if state is None:
            errors.append(f"{where}: QEMU stopped")
            return errors, index, ""
        after = state[1]
        traps = [trap for trap in state[2] if trap[0] == 0]
        following = commits[index + 1] if index + 1 < len(commits) else None
        if following is not None and following["cause"] == FETCH_FAULT and \
                commit["cause"] is None:
            deferred, traps = traps, []
        if commit["cause"] is not None:
            if not traps:
                errors.append(f"{where}: the model traps (cause {commit['cause']}), QEMU does not")
            elif (traps[0][1], traps[0][3]) != (commit["cause"], commit["tval"]):
                errors.append(f"{where}: trap cause {commit['cause']} tval {commit['tval']:08x}, "
                              f"QEMU cause {traps[0][1]} tval {traps[0][3]:08x}")
        elif traps:
            errors.append(f"{where}: QEMU traps with cause {traps[0][1]}, the model does not")
        changed = {reg for reg in range(1, 32) if before[reg] != after[reg]}
        if commit["rd"] is not None:
            changed.discard(commit["rd"])
            if "T" not in commit["flags"] and "U" not in commit["flags"] \
                    and after[commit["rd"]] != commit["value"]:
                errors.append(f"{where}: x{commit['rd']} = {commit['value']:08x}, "
                              f"QEMU {after[commit['rd']]:08x}")
        for reg in sorted(changed):
            errors.append(f"{where}: QEMU also writes x{reg} = {after[reg]:08x}")
        if errors:
            return errors, index + 1, ""
        steered = "D" in commit["flags"]
    return errors, len(commits), ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="standalone model executable")
    parser.add_argument("--qemu", default="qemu-system-riscv32")
    parser.add_argument("--cpu", help="QEMU CPU model and extensions, for example the Zfinx "
                                      "programs' rv32,f=false,d=false,zfa=false,zfinx=true")
    parser.add_argument("--boot", default="0x80000000")
    parser.add_argument("--timeout", type=float, default=120.0)
    parser.add_argument("--max-steps", type=int, default=500000)
    parser.add_argument("programs", nargs="+", help="ELF files, each with a .hex beside it")
    args = parser.parse_args()

    failures = 0
    for elf in args.programs:
        name = os.path.splitext(os.path.basename(elf))[0]
        hexfile = os.path.splitext(elf)[0] + ".hex"
        try:
            commits, model_note = run_model(args.model, hexfile, args.max_steps)
            if not commits or "E" not in commits[-1]["flags"]:
                raise RuntimeError("the model did not reach the tohost store")
            stream = QemuStream(args.qemu, elf, args.timeout, args.cpu)
            try:
                errors, compared, note = compare(commits, stream, int(args.boot, 0))
            finally:
                stream.stop()
        except (OSError, RuntimeError, TimeoutError) as error:
            print(f"FAIL {name}: {error}")
            failures += 1
            continue
        if errors:
            failures += 1
            print(f"FAIL {name}: {len(commits)} commits, mismatch after {compared}")
            for error in errors[:10]:
                print(f"  {error}")
        else:
            extra = f", {note}" if note else ""
            print(f"PASS {name}: {compared} of {len(commits)} commits agree{extra} ({model_note})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
