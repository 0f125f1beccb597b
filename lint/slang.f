// Every slang warning of the extra group fails lint
-Wextra
-Werror
