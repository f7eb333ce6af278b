import argparse
import os


def expand(root, path, sources, incdirs):
    with open(os.path.join(root, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f ") or line.startswith("-F "):
                expand(root, line[3:].strip(), sources, incdirs)
            elif line.startswith("+incdir+"):
                for item in line[len("+incdir+"):].split("+"):
                    if item:
                        incdirs.append(os.path.join(root, item))
            else:
                sources.append(os.path.join(root, line))


def main():
    parser = argparse.ArgumentParser(description="Print the files or include folders of .f lists.")
    parser.add_argument("kind", choices=("sources", "incdirs"))
    parser.add_argument("root")
    parser.add_argument("lists", nargs="*")
    args = parser.parse_args()
    sources, incdirs = [], []
    for path in args.lists:
        expand(args.root, os.path.relpath(path, args.root), sources, incdirs)
    items = sources if args.kind == "sources" else incdirs
    print(" ".join(dict.fromkeys(items)))


if __name__ == "__main__":
    main()
