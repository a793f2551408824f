"""Fail the elaboration check on reads past the end of an array (SV-276) that are not waived."""

import re
import sys

WARNING = re.compile(r"^Warning: \[SV-276\] (?P<file>\S+):(?P<line>\d+): this read of (?P<array>\S+) ")


def read_waivers(path):
    waivers = {}
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: a waiver needs a file, an array and a reason")
            waivers[(fields[0], fields[1])] = fields[2]
    return waivers


def main(waiver_path, logs):
    waivers = read_waivers(waiver_path)
    used = set()
    failed = []
    for log in logs:
        with open(log, encoding="utf-8") as text:
            for line in text:
                if "[SV-276]" not in line:
                    continue
                match = WARNING.match(line)
                if match is None:
                    failed.append(f"{log}: unparsed warning: {line.strip()}")
                    continue
                key = (match["file"], match["array"])
                if key in waivers:
                    used.add(key)
                else:
                    failed.append(f"{log}: {match['file']}:{match['line']} read of {match['array']} "
                                  "can pass the end of the array")
    for key in waivers:
        if key not in used:
            failed.append(f"{waiver_path}: waiver {key[0]} {key[1]} matches no warning")
    for entry in failed:
        print(f"elab: {entry}", file=sys.stderr)
    if failed:
        sys.exit(1)
    print(f"elab: no unwaived read past an array end ({len(used)} waived)")


if __name__ == "__main__":
    if len(sys.argv) < 3:
        sys.exit("usage: elab_check.py WAIVERS LOG...")
    main(sys.argv[1], sys.argv[2:])
