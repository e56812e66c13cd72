#!/usr/bin/env python3
"""Object cache for the C++ compiles of Verilator builds (OBJCACHE)."""

import hashlib
import json
import os
import pathlib
import shutil
import subprocess
import sys
import tempfile

SOURCE_SUFFIXES = (".cpp", ".cc", ".c")


def digest(data):
    return hashlib.sha256(data).hexdigest()


def file_digest(path):
    try:
        return digest(pathlib.Path(path).read_bytes())
    except OSError:
        return None


def compiler_identity(compiler):
    """Resolved path and version text of the compiler, so that another compiler never hits."""
    path = shutil.which(compiler) or compiler
    try:
        version = subprocess.run([path, "--version"], capture_output=True, text=True).stdout
    except OSError:
        version = ""
    return f"{os.path.realpath(path)}\n{version}"


def parse(command):
    """Return (source, object, dependency file) of a plain compile, or None.

    Only a compile of one C++ file to one object, with -MMD, is cached. Compiles
    that read a precompiled header (-include) or make one are passed through,
    because the dependency list does not name every header they read.
    """
    args = command[1:]
    if "-c" not in args or "-MMD" not in args:
        return None
    if any(a in ("-include", "-x", "-MF", "-MT", "-MQ", "-E", "-S", "-M", "-MM") for a in args):
        return None
    sources = [a for a in args if a.endswith(SOURCE_SUFFIXES) and not a.startswith("-")]
    if len(sources) != 1:
        return None
    source = sources[0]
    if "-o" in args:
        index = args.index("-o")
        if index + 1 >= len(args):
            return None
        output = args[index + 1]
    else:
        output = pathlib.Path(source).with_suffix(".o").name
    dependencies = str(pathlib.Path(output).with_suffix(".d"))
    return source, output, dependencies


def first_key(command, source, output):
    """Key of the command and the source text, without the file names."""
    args = []
    skip = False
    for arg in command[1:]:
        if skip:
            skip = False
            continue
        if arg == "-o":
            skip = True
            continue
        if arg == source:
            continue
        args.append(arg)
    text = json.dumps({"compiler": compiler_identity(command[0]), "args": args,
                       "source": file_digest(source), "output": pathlib.Path(output).suffix})
    return digest(text.encode())


def read_dependencies(path):
    """Files named in a make dependency file written by -MMD, without the target."""
    text = pathlib.Path(path).read_text().replace("\\\n", " ")
    files = []
    for line in text.splitlines():
        if ":" not in line:
            continue
        _, _, names = line.partition(":")
        files.extend(n for n in names.split() if n)
    return list(dict.fromkeys(files))


def lookup(entry_dir):
    """Return the entry folder whose every recorded header still matches, or None."""
    if not entry_dir.exists():
        return None
    for entry in sorted(entry_dir.iterdir()):
        if entry.name.startswith("."):
            continue
        manifest = entry / "manifest.json"
        if not manifest.exists():
            continue
        try:
            recorded = json.loads(manifest.read_text())
        except (OSError, ValueError):
            continue
        if all(file_digest(name) == hashed for name, hashed in recorded["files"].items()):
            return entry
    return None


def store(entry_dir, output, dependencies, files):
    """Write a new entry atomically beside any older ones."""
    entry_dir.mkdir(parents=True, exist_ok=True)
    staging = pathlib.Path(tempfile.mkdtemp(dir=entry_dir, prefix=".new-"))
    shutil.copy2(output, staging / "object")
    shutil.copy2(dependencies, staging / "dependencies")
    (staging / "manifest.json").write_text(json.dumps({"files": files}) + "\n")
    name = digest(json.dumps(files, sort_keys=True).encode())[:16]
    try:
        staging.rename(entry_dir / name)
    except OSError:
        shutil.rmtree(staging, ignore_errors=True)


def note(folder, outcome, source):
    """Count hits and misses in a log beside the cache."""
    with open(pathlib.Path(folder) / "log.txt", "a") as stream:
        stream.write(f"{outcome} {os.getcwd()}/{source}\n")


def main():
    command = sys.argv[1:]
    if not command:
        print("objcache: usage: objcache.py COMPILER ARGS...", file=sys.stderr)
        return 2
    folder = os.environ.get("OBJCACHE_DIR", "")
    parsed = parse(command) if folder else None
    if parsed is None:
        return subprocess.call(command)
    source, output, dependencies = parsed
    entry_dir = pathlib.Path(folder) / first_key(command, source, output)

    # Reuse an object whose source, flags and headers are unchanged
    hit = lookup(entry_dir)
    if hit is not None:
        shutil.copyfile(hit / "object", output)
        shutil.copyfile(hit / "dependencies", dependencies)
        note(folder, "hit", source)
        return 0

    # Compile, then record every header the compiler read
    code = subprocess.call(command)
    if code != 0 or not pathlib.Path(output).exists() or not pathlib.Path(dependencies).exists():
        return code
    files = {}
    for name in read_dependencies(dependencies):
        hashed = file_digest(name)
        if hashed is None:
            return code
        files[name] = hashed
    store(entry_dir, output, dependencies, files)
    note(folder, "miss", source)
    return code


if __name__ == "__main__":
    sys.exit(main())
