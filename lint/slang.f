# slang lint options
#
# Every waiver (-Wno-...) names its reason in the comment above it.

# Warnings beyond the default set, each one fatal
-Wextra
-Werror

--timescale 1ns/1ps
