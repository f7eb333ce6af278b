import argparse
import os


def expand(root, path, sources, incdirs, lists):
    lists.append(path)
    with open(os.path.join(root, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f ") or line.startswith("-F "):
                expand(root, line[3:].strip(), sources, incdirs, lists)
            elif line.startswith("+incdir+"):
                for item in line[len("+incdir+"):].split("+"):
                    if item:
                        incdirs.append(os.path.join(root, item))
            else:
                sources.append(os.path.join(root, line))


def checker_lists(root, lists):
    """dv/checkers/<unit>.f of every rtl/<unit>/files.f in the lists.

    A checker binds into its unit's modules, so its list joins a build only
    when the unit's RTL does.
    """
    found = []
    for path in lists:
        parts = os.path.normpath(path).split(os.sep)
        if len(parts) == 3 and parts[0] == "rtl" and parts[2] == "files.f":
            checker = os.path.normpath(os.path.join(root, "dv", "checkers", parts[1] + ".f"))
            if os.path.isfile(checker):
                found.append(checker)
    return found


def main():
    parser = argparse.ArgumentParser(description="Print the files, include folders or checker lists of .f lists.")
    parser.add_argument("kind", choices=("sources", "incdirs", "checkers"))
    parser.add_argument("root")
    parser.add_argument("lists", nargs="*")
    args = parser.parse_args()
    sources, incdirs, lists = [], [], []
    for path in args.lists:
        expand(args.root, os.path.relpath(path, args.root), sources, incdirs, lists)
    if args.kind == "checkers":
        items = checker_lists(args.root, lists)
    else:
        items = sources if args.kind == "sources" else incdirs
    print(" ".join(dict.fromkeys(items)))


if __name__ == "__main__":
    main()
