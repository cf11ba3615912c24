"""Sum the wall seconds of every job that a run left under build/.

A job is a file named start or <name>.start, and its time is the seconds or
<name>.seconds beside it. A planted-fault row is one job with its build, so
the copies' own build folders are not read.
"""

import argparse
import os
import pathlib
import sys


def jobs(build, since):
    for folder, subfolders, files in os.walk(build):
        path = pathlib.Path(folder)
        relative = path.relative_to(build).parts
        if relative in (("venv",), ("ccache",)):
            subfolders[:] = []
            continue
        if relative[:1] == ("mutants",) and len(relative) == 2:
            subfolders[:] = []
        for name in files:
            if name != "start" and not name.endswith(".start"):
                continue
            start = path / name
            if since is not None and start.stat().st_mtime < since:
                continue
            yield start, path / (name[:-len("start")] + "seconds")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=pathlib.Path)
    parser.add_argument("--since", type=pathlib.Path, help="count only jobs started after this file was written")
    parser.add_argument("--list", action="store_true", help="print each job and its seconds")
    arguments = parser.parse_args()

    since = arguments.since.stat().st_mtime if arguments.since else None
    total, count, unread = 0, 0, []
    for start, seconds in sorted(jobs(arguments.build, since)):
        count += 1
        try:
            value = int(seconds.read_text().strip())
        except (OSError, ValueError):
            unread.append(seconds)
            continue
        total += value
        if arguments.list:
            print(f"{value:6d}  {start.relative_to(arguments.build)}")
    if unread:
        print(f"job-slot total unknown: {len(unread)} of {count} jobs left no readable seconds, "
              f"the others took {total} s; first: {unread[0]}")
        return 1
    if not count:
        print(f"job-slot total unknown: no job left its times under {arguments.build}")
        return 1
    print(f"job-slot total {total} s over {count} jobs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
