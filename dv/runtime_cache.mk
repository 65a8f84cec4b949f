# Compiler cache of the Verilator runtime library

# Cache only the runtime library, which every model compiles with the same flags. The model's
# own files include a precompiled header of over 100 MB, which the cache hashes on every call
# at about twice the compile time, and they never hit in a clean build folder.
$(VK_GLOBAL_OBJS): OBJCACHE := ccache
