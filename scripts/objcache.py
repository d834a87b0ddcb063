#!/usr/bin/env python3
# =============================================================================
# objcache.py : reuse of Verilator runtime objects across builds
# =============================================================================
"""Runs a compile command, given as the arguments. When the command compiles
a file of the Verilator runtime library (-c -o NAME.o SOURCE, with SOURCE
under OBJCACHE_ROOT), the object is taken from OBJCACHE_DIR if the same
command on the same source built it before, and stored there otherwise.

With OBJCACHE_PCH naming a folder, the runtime headers are precompiled once
in that folder for each set of compile flags and shared by every build. The
model's own precompiled header is then not made: its command writes an empty
file, and each model file includes the shared header and then the model's
header as text. Every other command runs unchanged."""

import fcntl
import hashlib
import os
import pathlib
import shutil
import subprocess
import sys

# Runtime headers that every coverage model includes
RUNTIME_HEADERS = ("verilated.h", "verilated_cov.h", "verilated_covergroup.h",
                   "verilated_timing.h")


def cached_object(command):
    """The output and source of a runtime compile, or None."""
    root = os.environ.get("OBJCACHE_ROOT", "")
    if "-c" not in command or "-o" not in command:
        return None
    index = command.index("-o")
    if index + 1 >= len(command):
        return None
    output, source = command[index + 1], command[-1]
    if not root or not source.startswith(root) or not output.endswith(".o"):
        return None
    return output, source


# -----------------------------------------------------------------------------
# Shared precompiled header
# -----------------------------------------------------------------------------
def model_header(command):
    """Index of '-include <prefix>__pch.h.fast' (or .slow) in a model
    compile, or None."""
    for index, word in enumerate(command[:-1]):
        following = command[index + 1]
        if word == "-include" and following.endswith(("__pch.h.fast", "__pch.h.slow")):
            return index
    return None


def shared_header(folder, flags):
    """Path of the shared header, whose precompiled form for these flags is
    made first if missing, or None when that compile fails. GCC takes the
    variant that matches the flags from the folder <header>.gch."""
    header = pathlib.Path(folder).resolve() / "runtime.h"
    variants = header.with_name(header.name + ".gch")
    variants.mkdir(parents=True, exist_ok=True)
    key = hashlib.sha256("\0".join(flags).encode()).hexdigest()[:24]
    variant = variants / key
    with open(header.with_name("lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not header.is_file():
            header.write_text("".join(f'#include "{name}"\n' for name in RUNTIME_HEADERS))
        if variant.is_file():
            return header
        partial = header.with_name(f"{key}.{os.getpid()}.tmp")
        code = subprocess.call(flags + ["-c", "-x", "c++-header", str(header),
                                        "-o", str(partial)])
        if code != 0:
            partial.unlink(missing_ok=True)
            return None
        os.replace(partial, variant)
    return header


def without_model_pch(command, folder):
    """The command of a model file with the shared header in place of the
    model's precompiled one. The model header is read as text after it."""
    index = model_header(command)
    model = command[index + 1].rsplit(".", 1)[0]
    rest = command[:index] + command[index + 2:]
    flags = [word for word in rest[:-1] if word not in ("-c", "-MMD", "-MP")]
    header = shared_header(folder, flags)
    first = ["-include", str(header)] if header else []
    return command[:index] + first + ["-include", model] + command[index + 2:]


def is_model_pch(command):
    """True for the compile of a model's own precompiled header."""
    return "c++-header" in command and "-o" in command and \
        command[command.index("-o") + 1].endswith(".gch")


def main():
    command = sys.argv[1:]
    pch = os.environ.get("OBJCACHE_PCH")
    if pch and is_model_pch(command):
        pathlib.Path(command[command.index("-o") + 1]).write_bytes(b"")
        return 0
    if pch and model_header(command) is not None:
        return subprocess.call(without_model_pch(command, pch))

    folder = os.environ.get("OBJCACHE_DIR")
    found = cached_object(command) if folder else None
    if found is None:
        return subprocess.call(command)

    # The key holds the command without its output name, and the source text
    output, source = found
    key = hashlib.sha256()
    key.update("\0".join(word for word in command if word != output).encode())
    key.update(pathlib.Path(source).read_bytes())
    cache = pathlib.Path(folder) / f"{pathlib.Path(output).stem}-{key.hexdigest()[:24]}.o"
    if cache.is_file():
        shutil.copyfile(cache, output)
        return 0

    code = subprocess.call(command)
    if code == 0:
        cache.parent.mkdir(parents=True, exist_ok=True)
        partial = cache.with_suffix(f".{os.getpid()}.tmp")
        shutil.copyfile(output, partial)
        os.replace(partial, cache)
    return code


if __name__ == "__main__":
    sys.exit(main())
