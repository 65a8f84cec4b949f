# Compiler cache of the Verilator runtime library

# Cache only the runtime library, which every model compiles with the same flags. A model's
# own files never hit in a clean build folder, and each miss costs about a second of CPU
# time on top of the compile.
$(VK_GLOBAL_OBJS): OBJCACHE := ccache
