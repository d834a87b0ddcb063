#!/usr/bin/env python3
# =============================================================================
# objcache.py : reuse of Verilator runtime objects across builds
# =============================================================================
"""Runs a compile command, given as the arguments. When the command compiles
a file of the Verilator runtime library (-c -o NAME.o SOURCE, with SOURCE
under OBJCACHE_ROOT), the object is taken from OBJCACHE_DIR if the same
command on the same source built it before, and stored there otherwise.
Every other command runs unchanged."""

import hashlib
import os
import pathlib
import shutil
import subprocess
import sys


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


def main():
    command = sys.argv[1:]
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
