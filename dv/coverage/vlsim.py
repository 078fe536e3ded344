#!/usr/bin/env python3
# Coverage simulation in Verilator

import fcntl
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
OUT = os.path.abspath(os.environ.get("COV_OUT", "build/coverage"))
TEST = os.environ.get("COV_TEST", "adhoc")
FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user", "--skip-identical", "-Wno-fatal",
         "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN", "--output-split", "5000",
         "-MAKEFLAGS", "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1", "-CFLAGS", "-w"]


def say(text):
    print("vlsim: " + text, flush=True)


# Take the simulator's arguments: -f, --top, --seed, -G, --check, plusargs and source files
def parse(argv):
    options = {"-f": [], "--top": None, "--seed": "1", "-G": [], "--check": None, "sources": [], "plusargs": []}
    words = iter(argv)
    for word in words:
        if word in options:
            value = next(words)
            options[word] = options[word] + [value] if isinstance(options[word], list) else value
        elif word.startswith("-G"):
            options["-G"].append(word[2:])
        elif word.startswith("+"):
            options["plusargs"].append(word)
        elif word.endswith((".v", ".sv", ".c", ".so", ".vlt")) and os.path.isfile(word):
            options["sources"].append(os.path.abspath(word))
        else:
            sys.exit("vlsim: cannot read the argument " + word)
    if not options["--top"] or not options["-f"]:
        sys.exit("vlsim: need -f FILELIST and --top TOP")
    return options


# Build once per top, parameters and file set; Verilator skips a build whose sources are unchanged
def build(options):
    top, sources = options["--top"], options["sources"]
    filelists = [os.path.abspath(f) for f in options["-f"]]
    modules = {os.path.splitext(os.path.basename(token))[0]
               for f in filelists for token in re.sub(r"//.*", "", open(f).read()).split()}
    points = [p for p in sorted(glob.glob(os.path.join(HERE, "points", "*.sv")))
              if modules & set(re.findall(r"^\s*bind\s+(\w+)", open(p).read(), re.M))]
    key = hashlib.sha1("\0".join([top] + sorted(options["-G"]) + filelists + sources + FLAGS).encode()).hexdigest()
    build_dir = os.path.join(OUT, "obj", top + "-" + key[:12])
    os.makedirs(build_dir, exist_ok=True)
    with open(build_dir + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        say("building %s for %s" % (top, TEST))
        libraries = [s for s in sources if s.endswith(".so")]
        c_files = [s for s in sources if s.endswith(".c")]
        if c_files:
            libraries.append(os.path.join(build_dir, "libdpi.so"))
            if not os.path.isfile(libraries[-1]) or os.path.getmtime(libraries[-1]) < max(map(os.path.getmtime, c_files)):
                subprocess.run(["gcc", "-std=c99", "-O2", "-D_POSIX_C_SOURCE=200809L", "-fPIC", "-shared", "-o",
                                libraries[-1]] + c_files, check=True)
        command = [os.environ.get("VERILATOR", "verilator")] + FLAGS + ["--top-module", top]
        command += ["-G" + p for p in options["-G"]] + [os.path.join(HERE, "coverage.vlt")]
        command += [arg for f in filelists for arg in ("-f", f)] + points
        command += [s for s in sources if s.endswith((".v", ".sv", ".vlt"))] + libraries
        command += [arg for library in libraries for arg in ("-LDFLAGS", "-Wl,-rpath," + os.path.dirname(library))]
        command += ["--Mdir", build_dir, "-o", "Vsim", "--build-jobs", os.environ.get("COV_BUILD_JOBS", "4")]
        log_path = os.path.join(build_dir, "build.log")
        with open(log_path, "w") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            sys.stdout.write("".join(open(log_path).readlines()[-30:]))
            sys.exit("vlsim: build of %s failed, log in %s" % (top, log_path))
    return os.path.join(build_dir, "Vsim")


# Run with coverage on, and fail on any error message or a time-out, as the team simulator does
def run(binary, options):
    data_dir = os.path.join(OUT, "data", TEST)
    os.makedirs(data_dir, exist_ok=True)
    handle, data_file = tempfile.mkstemp(prefix="%s-s%s-" % (options["--top"], options["--seed"]), suffix=".dat",
                                         dir=data_dir)
    os.close(handle)
    seed = options["--seed"] if options["--seed"] not in ("", "0") else "1073741824"
    limit = os.environ.get("COV_RUN_LIMIT", "600")
    process = subprocess.Popen(["timeout", limit, "stdbuf", "-oL", binary, "+verilator+seed+" + seed,
                                "+verilator+error+limit+100000", "+verilator+coverage+file+" + data_file] +
                               options["plusargs"], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace")
    errors = 0
    for line in process.stdout:
        sys.stdout.write(line)
        errors += line.startswith("%Fatal") or "%Error" in line
    status = process.wait()
    if status == 124:
        say("%%Error: run stopped after %s s of wall-clock time (COV_RUN_LIMIT), a time-out fails" % limit)
    if os.path.getsize(data_file) == 0:
        os.remove(data_file)
    return status or (1 if errors else 0)


if __name__ == "__main__":
    options = parse(sys.argv[1:])
    binary = build(options)
    sys.exit(0 if os.environ.get("COV_BUILD_ONLY") else run(binary, options))
