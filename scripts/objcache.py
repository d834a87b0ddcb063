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
header as text. A model whose headers exceed MODEL_TEXT_LIMIT keeps its own
precompiled header. Every other command runs unchanged."""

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

# Bytes of model headers above which a build keeps its own precompiled
# header. Read as text, the 1.7 MB of the top-level model's headers added
# about 1.9 s to every file against 0.15 s for a unit model's 65 kB.
MODEL_TEXT_LIMIT = 250_000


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


def small_model(name):
    """True when the headers of the model whose precompiled header is
    <prefix>__pch.h... are small enough to read as text in every file."""
    prefix = pathlib.Path(name).name.split("__pch.h")[0]
    size = sum(path.stat().st_size for path in pathlib.Path(".").glob(f"{prefix}*.h")
               if "__pch.h" not in path.name)
    return size <= MODEL_TEXT_LIMIT


def main():
    command = sys.argv[1:]
    pch = os.environ.get("OBJCACHE_PCH")
    if pch and is_model_pch(command) and small_model(command[command.index("-o") + 1]):
        pathlib.Path(command[command.index("-o") + 1]).write_bytes(b"")
        return 0
    index = model_header(command) if pch else None
    if index is not None and small_model(command[index + 1]):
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
